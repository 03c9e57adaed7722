// ============================================================================
// jlb_snet_ring_formal.sv
// Formal harness for ring delivery, host and two endpoints
// ============================================================================

module jlb_snet_ring_formal
  import jlb_pkg::*;
#(
    parameter int unsigned ResponseTimeout = 24,
    parameter int unsigned CompleteBound   = 15,
    parameter int unsigned ActivePort      = 1,
    parameter bit          CleanRing       = 1'b0,
    parameter int unsigned Ports           = 2,
    parameter int unsigned Links           = 3
) (
    input logic                  clk,
    input logic [     Links-1:0] corrupt,
    input logic [Links-1:0][4:0] corrupt_bit,
    input logic                  corrupt_stop,
    input logic [           3:0] attempt_limit
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned ReqTagW = 3;
  localparam int unsigned MaxReqTag = (1 << ReqTagW) - 1;
  localparam int unsigned AgeW = 8;
  localparam int unsigned Tags = 1 << ReqTagW;

  // Payload word of a request: destination in the top nibble, tag below
  localparam int unsigned PayDstLow = RingW - NodeW;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Attempt limit is fixed for the run
  logic [3:0] attempt_limit_q;

  always_ff @(posedge clk) attempt_limit_q <= attempt_limit;

  always_comb begin
    if (started_q) assume (attempt_limit == attempt_limit_q);
  end

  // ==========================================================================
  // Host
  // ==========================================================================

  host_cfg_t                                  host_cfg;
  logic                                       inject_done_p;
  logic                                       undeliverable_p;
  logic         [ NumDomains-1:0]             link_error_p;
  logic         [NumChannels-1:0]             chan_req_valid;
  logic         [NumChannels-1:0]             chan_req_last;
  logic         [NumChannels-1:0][      31:0] chan_req_data;
  logic         [NumChannels-1:0]             chan_req_ready;
  logic         [NumChannels-1:0]             cpl_valid;
  chan_cpl_t    [NumChannels-1:0]             cpl;
  logic         [ NumDomains-1:0]             status_valid;
  status_word_t [ NumDomains-1:0]             status;
  logic         [ NumDomains-1:0]             sched_idle;
  ring_flit_t                                 host_ring_flit;
  ring_flit_t                                 ring_host_flit;

  always_comb begin
    host_cfg = '0;
    host_cfg.attempt_limit = attempt_limit_q;
    host_cfg.response_timeout = TimeoutW'(ResponseTimeout);
  end

  jlb_snet_host u_host (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_host_cfg            (host_cfg),
      .host_regs_inject_done_p  (inject_done_p),
      .host_regs_undeliverable_p(undeliverable_p),
      .host_regs_link_error_p   (link_error_p),
      .dom_pwr_on               (4'b0011),
      .chan_host_req_valid      (chan_req_valid),
      .chan_host_req_last       (chan_req_last),
      .chan_host_req_data       (chan_req_data),
      .host_chan_req_ready      (chan_req_ready),
      .host_chan_cpl_valid      (cpl_valid),
      .host_chan_cpl            (cpl),
      .host_sched_status_valid  (status_valid),
      .host_sched_status        (status),
      .host_sched_idle          (sched_idle),
      .host_ring_flit           (host_ring_flit),
      .ring_host_flit           (ring_host_flit)
  );

  // ==========================================================================
  // Request channels 0 and 1
  // ==========================================================================

  // The active channel sends one-word WRITEs back to back, each payload
  // tagged with its destination and request number. ActivePort equal to
  // Ports makes both channels active.
  logic [Ports-1:0]              drv_busy_q;
  logic [Ports-1:0]              drv_payload_q;
  logic [Ports-1:0][ReqTagW-1:0] accepted_q;

  for (genvar p = 0; p < Ports; p++) begin : g_drv
    chan_cmd_t cmd;

    always_comb begin
      cmd      = '0;
      cmd.dst  = NodeW'(p);
      cmd.op   = OP_WRITE;
      cmd.len  = LenW'(1);
      cmd.addr = RegAddrW'(p);
    end

    assign chan_req_valid[p] = drv_busy_q[p];
    assign chan_req_last[p]  = drv_payload_q[p];
    assign chan_req_data[p]  = drv_payload_q[p] ?
        {NodeW'(p), (RingW - NodeW - ReqTagW)'(0), accepted_q[p]} : 32'(cmd);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drv_busy_q[p]    <= 1'b0;
        drv_payload_q[p] <= 1'b0;
        accepted_q[p]    <= '0;
      end else if (!drv_busy_q[p]) begin
        drv_busy_q[p] <= ((p == ActivePort) || (ActivePort == Ports)) &&
            (accepted_q[p] != ReqTagW'(MaxReqTag));
      end else if (chan_req_ready[p]) begin
        drv_payload_q[p] <= !drv_payload_q[p];
        drv_busy_q[p]    <= !drv_payload_q[p];
        if (drv_payload_q[p]) accepted_q[p] <= accepted_q[p] + 1'b1;
      end
    end
  end

  for (genvar c = Ports; c < NumChannels; c++) begin : g_idle_chan
    assign chan_req_valid[c] = 1'b0;
    assign chan_req_last[c]  = 1'b0;
    assign chan_req_data[c]  = '0;
  end

  // ==========================================================================
  // Ring with corrupting links
  // ==========================================================================

  // Each link flips at most one data bit per packet. A packet crosses at
  // most three links, and CRC-16 with polynomial 0x1021 detects every error
  // of up to three bits at these lengths, so every corruption is detectable.
  ring_flit_t [Links-1:0] link_in;
  ring_flit_t [Links-1:0] link_out;
  logic       [Links-1:0] link_hit_q;
  logic                   stopped_q;
  logic                   stopped;

  // A clean ring has no corruption from reset on
  assign stopped = stopped_q || corrupt_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stopped_q <= CleanRing;
    else if (corrupt_stop) stopped_q <= 1'b1;
  end

  for (genvar l = 0; l < Links; l++) begin : g_link
    logic flip;

    assign flip = corrupt[l] && link_in[l].valid && !link_hit_q[l] && !stopped;

    always_comb begin
      link_out[l] = link_in[l];
      if (flip) link_out[l].data = link_in[l].data ^ (RingW'(1) << corrupt_bit[l]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) link_hit_q[l] <= 1'b0;
      else if (link_in[l].valid && link_in[l].eop) link_hit_q[l] <= 1'b0;
      else if (flip) link_hit_q[l] <= 1'b1;
    end
  end

  // ==========================================================================
  // Nodes and endpoint link layers
  // ==========================================================================

  ring_flit_t [Ports-1:0]                 node_ring_out;
  ring_flit_t [Ports-1:0]                 node_rx_flit;
  ring_flit_t [Ports-1:0]                 ep_tx_flit;
  logic       [Ports-1:0]                 ep_tx_ready;
  logic       [Ports-1:0]                 wr_valid;
  logic       [Ports-1:0]                 wr_last;
  logic       [Ports-1:0][RegAddrW-1:0]   wr_addr;
  logic       [Ports-1:0][   RingW-1:0]   wr_data;

  assign link_in[0]     = host_ring_flit;
  assign link_in[1]     = node_ring_out[0];
  assign link_in[2]     = node_ring_out[1];
  assign ring_host_flit = link_out[2];

  for (genvar p = 0; p < Ports; p++) begin : g_ep
    logic                                   rd_valid;
    logic [RegAddrW-1:0]                    rd_addr;
    logic [         2:0]                    rd_len;

    jlb_snet_node #(
        .NodeId(NodeW'(p))
    ) u_node (
        .clk             (clk),
        .rst_n           (rst_n),
        .dom_pwr_on      (1'b1),
        .ring_in_flit    (link_out[p]),
        .ring_out_flit   (node_ring_out[p]),
        .node_ep_rx_flit (node_rx_flit[p]),
        .ep_node_tx_flit (ep_tx_flit[p]),
        .node_ep_tx_ready(ep_tx_ready[p])
    );

    jlb_ep_link u_link (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ep_id               (NodeW'(p)),
        .node_ep_rx_flit     (node_rx_flit[p]),
        .ep_node_tx_flit     (ep_tx_flit[p]),
        .node_ep_tx_ready    (ep_tx_ready[p]),
        .link_ep_wr_valid    (wr_valid[p]),
        .link_ep_wr_last     (wr_last[p]),
        .link_ep_wr_addr     (wr_addr[p]),
        .link_ep_wr_data     (wr_data[p]),
        .ep_link_wr_code     (RESP_OK),
        .link_ep_rd_valid    (rd_valid),
        .link_ep_rd_addr     (rd_addr),
        .link_ep_rd_len      (rd_len),
        .ep_link_rd_data     ('0),
        .ep_link_rd_code     (RESP_OK),
        .ep_link_status      ('0),
        .ep_link_status_req_p(1'b0)
    );
  end

  // ==========================================================================
  // Delivery bookkeeping
  // ==========================================================================

  logic [Ports-1:0][ReqTagW-1:0]           applied_next_q;
  logic [Ports-1:0][   Tags-1:0]           applied_q;
  logic [Ports-1:0][ReqTagW-1:0]           completed_q;
  logic [Ports-1:0][   Tags-1:0][AgeW-1:0] age_q;
  logic [Ports-1:0][ReqTagW-1:0]           wr_tag;
  logic [Ports-1:0][  NodeW-1:0]           wr_dst;
  logic [Ports-1:0]                        outstanding;
  logic [Ports-1:0]                        failed_q;

  for (genvar p = 0; p < Ports; p++) begin : g_book
    assign wr_tag[p]      = wr_data[p][ReqTagW-1:0];
    assign wr_dst[p]      = wr_data[p][RingW-1:PayDstLow];
    assign outstanding[p] = (completed_q[p] != accepted_q[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_next_q[p] <= '0;
        applied_q[p]      <= '0;
        completed_q[p]    <= '0;
        failed_q[p]       <= 1'b0;
      end else begin
        if (cpl_valid[p] && cpl[p].link_error) failed_q[p] <= 1'b1;
        if (wr_valid[p]) begin
          applied_next_q[p]         <= wr_tag[p] + 1'b1;
          applied_q[p][wr_tag[p]]   <= 1'b1;
        end
        if (cpl_valid[p]) completed_q[p] <= completed_q[p] + 1'b1;
      end
    end

    // Age of each request counts from the later of its acceptance and the
    // end of corruption
    for (genvar t = 0; t < Tags; t++) begin : g_age
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q[p][t] <= '0;
        end else if (chan_req_ready[p] && drv_payload_q[p] && accepted_q[p] == ReqTagW'(t)) begin
          age_q[p][t] <= '0;
        end else if (stopped_q && age_q[p][t] != '1) begin
          age_q[p][t] <= age_q[p][t] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_prop
    always_comb begin
      if (rst_n) begin
        // applied only at its own destination, once, in order, and only if sent
        a_apply_own_node : assert (!wr_valid[p] || (wr_dst[p] == NodeW'(p)));
        a_apply_once_in_order :
        assert (!wr_valid[p] || ((wr_tag[p] >= applied_next_q[p]) && (wr_tag[p] < accepted_q[p])));
        a_apply_single_word : assert (!wr_valid[p] || wr_last[p]);

        // one completion per request, in order, and a good one only if applied
        a_cpl_has_request : assert (!cpl_valid[p] || outstanding[p]);
        a_cpl_op : assert (!cpl_valid[p] || (cpl[p].op == OP_WRITE));
        a_cpl_applied :
        assert (!cpl_valid[p] || cpl[p].link_error || applied_q[p][completed_q[p]]);

        // without a failed request nothing is skipped
        a_apply_no_skip : assert (!wr_valid[p] || failed_q[p] || (wr_tag[p] == applied_next_q[p]));
      end
    end
  end

  // The bound is checked on the clean ring only. With corruption the first
  // retry by timeout lies beyond the depth that the solver reaches.
  if (CleanRing) begin : g_bound
    for (genvar p = 0; p < Ports; p++) begin : g_port
      always_comb begin
        if (rst_n) begin
          a_cpl_bound :
          assert (!outstanding[p] || (age_q[p][completed_q[p]] <= AgeW'(CompleteBound)));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_cpl_idle_channels : assert (cpl_valid[NumChannels-1:Ports] == '0);
    end
  end

endmodule
