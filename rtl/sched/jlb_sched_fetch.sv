// ============================================================================
// jlb_sched_fetch.sv
// AXI4 read manager with burst tag FIFO
// ============================================================================

module jlb_sched_fetch
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                            clk,
    // Asserts on clock edges only, and also tells RREADY that the scheduler runs
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                            por_n,
    // requesters
    input  logic        [NumRequesters-1:0] req_fetch_valid,
    input  fetch_req_t  [NumRequesters-1:0] req_fetch_req,
    output logic        [NumRequesters-1:0] fetch_req_grant_p,
    output logic                            fetch_req_beat_valid_q,
    output fetch_beat_t                     fetch_req_beat_q,
    output logic                            fetch_prog_ready_q,
    output logic                            fetch_regs_error_p,
    output logic                            fetch_regs_stray_p,
    // AXI4 read channels
    output logic                            axi_arvalid,
    input  logic                            axi_arready,
    output logic        [       AxiIdW-1:0] axi_arid,
    output logic        [     AxiAddrW-1:0] axi_araddr,
    output logic        [              7:0] axi_arlen,
    output logic        [              2:0] axi_arsize,
    output logic        [              1:0] axi_arburst,
    output logic                            axi_arlock,
    output logic        [              3:0] axi_arcache,
    output logic        [              2:0] axi_arprot,
    output logic        [              3:0] axi_arqos,
    input  logic                            axi_rvalid,
    output logic                            axi_rready,
    input  logic        [       AxiIdW-1:0] axi_rid,
    input  logic        [     AxiDataW-1:0] axi_rdata,
    input  logic        [              1:0] axi_rresp,
    input  logic                            axi_rlast
);

  localparam int unsigned TagDepth = MaxOutstanding;
  localparam int unsigned PendingW = $clog2(MaxOutstanding * (2 ** BeatsW) + 1);

  typedef struct packed {
    logic [RequesterW-1:0] requester;
    fetch_kind_e           kind;
    logic [BeatsW-1:0]     beats_m1;
  } tag_entry_t;

  // ==========================================================================
  // Outstanding read beats
  // ==========================================================================

  logic                ar_fire;
  logic                r_fire;
  logic [PendingW-1:0] pending_beats_q;
  logic                pending_none;
  logic                drained_q;

  assign ar_fire      = axi_arvalid && axi_arready;
  assign r_fire       = axi_rvalid && axi_rready;
  assign pending_none = (pending_beats_q == '0);

  // The count and the port flops below are reset by por_n only, so every
  // transfer that the memory sees is counted, also while rst_n is low. Their
  // inputs come from registers whose reset asserts on clock edges, so they
  // never see rst_n inside their setup window. A beat with nothing
  // outstanding is a stray beat and is not counted.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      pending_beats_q <= '0;
    end else if (ar_fire || r_fire) begin
      pending_beats_q <= pending_beats_q
                       + (ar_fire ? PendingW'(axi_arlen) + PendingW'(1) : '0)
                       - PendingW'(r_fire && !pending_none);
    end
  end

  // Every beat is discarded until the bursts of the last controller run have
  // ended, and no read is issued before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drained_q <= 1'b0;
    else if (pending_none && !axi_arvalid) drained_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_prog_ready_q <= 1'b0;
    else fetch_prog_ready_q <= drained_q;
  end

  // ==========================================================================
  // Tag FIFO
  // ==========================================================================

  logic       [$clog2(TagDepth+1)-1:0] unused_tag_count;
  logic                                tag_push;
  logic                                tag_pop;
  tag_entry_t                          tag_push_entry;
  tag_entry_t                          tag_head;
  logic                                tag_not_full;
  logic                                tag_not_empty;
  logic                                tag_full;
  logic                                tag_empty;

  jlb_fifo #(
      .Width($bits(tag_entry_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tag_push),
      .push_ready(tag_not_full),
      .push_data (tag_push_entry),
      .pop_valid (tag_not_empty),
      .pop_ready (tag_pop),
      .pop_data  (tag_head),
      .count     (unused_tag_count)
  );

  assign tag_full  = !tag_not_full;
  assign tag_empty = !tag_not_empty;

  // ==========================================================================
  // Request arbitration
  // ==========================================================================

  logic [RequesterW-1:0] rr_next_q;
  logic                  grant_any;
  logic [RequesterW-1:0] grant_index;
  logic                  ar_slot_free;

  assign ar_slot_free = !axi_arvalid || axi_arready;

  // Round robin in two passes: first from the pointer up, then from zero
  always_comb begin
    grant_any   = 1'b0;
    grant_index = '0;
    for (int unsigned i = 0; i < NumRequesters; i++) begin
      if (!grant_any && req_fetch_valid[i] && (RequesterW'(i) >= rr_next_q)) begin
        grant_any   = 1'b1;
        grant_index = RequesterW'(i);
      end
    end
    for (int unsigned i = 0; i < NumRequesters; i++) begin
      if (!grant_any && req_fetch_valid[i]) begin
        grant_any   = 1'b1;
        grant_index = RequesterW'(i);
      end
    end
  end

  fetch_req_t grant_req;

  always_comb begin
    grant_req = req_fetch_req[0];
    for (int unsigned i = 1; i < NumRequesters; i++) begin
      if (grant_index == RequesterW'(i)) grant_req = req_fetch_req[i];
    end
  end

  assign tag_push = grant_any && ar_slot_free && !tag_full && drained_q;

  always_comb begin
    for (int unsigned i = 0; i < NumRequesters; i++)
    fetch_req_grant_p[i] = tag_push && (grant_index == RequesterW'(i));
  end

  assign tag_push_entry.requester = grant_index;
  assign tag_push_entry.kind      = grant_req.kind;
  assign tag_push_entry.beats_m1  = grant_req.beats_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_next_q <= '0;
    else if (tag_push)
      rr_next_q <= (grant_index == RequesterW'(NumRequesters - 1)) ? '0 : grant_index + 1'b1;
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  // An address shown when the scheduler reset asserts stays until ARREADY,
  // because tag_push is low from the reset on
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      axi_arvalid <= 1'b0;
      axi_araddr  <= '0;
      axi_arlen   <= '0;
    end else if (ar_slot_free) begin
      axi_arvalid <= tag_push;
      if (tag_push) begin
        axi_araddr <= grant_req.addr;
        axi_arlen  <= 8'(grant_req.beats_m1);
      end
    end
  end

  assign axi_arid    = '0;
  assign axi_arsize  = 3'd3;
  assign axi_arburst = 2'b01;
  assign axi_arlock  = 1'b0;
  assign axi_arcache = 4'b0010;
  assign axi_arprot  = 3'b010;
  assign axi_arqos   = '0;

  // ==========================================================================
  // Read data capture
  // ==========================================================================

  logic                r_valid_q;
  logic [AxiDataW-1:0] r_data_q;
  logic                r_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_error_q <= 1'b0;
    end else begin
      r_valid_q <= r_fire && drained_q;
      if (r_fire) r_error_q <= axi_rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) r_data_q <= axi_rdata;
  end

  // ==========================================================================
  // Beat routing
  // ==========================================================================

  logic [BeatsW-1:0] beat_index_q;
  logic              route_valid;
  logic              route_last;

  assign route_valid = r_valid_q && !tag_empty;
  assign route_last  = (beat_index_q == tag_head.beats_m1);
  assign tag_pop     = route_valid && route_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_index_q <= '0;
    else if (route_valid) beat_index_q <= route_last ? '0 : beat_index_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_beat_valid_q <= 1'b0;
      fetch_regs_error_p     <= 1'b0;
      fetch_regs_stray_p     <= 1'b0;
    end else begin
      fetch_req_beat_valid_q <= route_valid;
      fetch_regs_error_p     <= route_valid && r_error_q;
      fetch_regs_stray_p     <= r_valid_q && tag_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid) begin
      fetch_req_beat_q.requester <= tag_head.requester;
      fetch_req_beat_q.kind      <= tag_head.kind;
      fetch_req_beat_q.error     <= r_error_q;
      fetch_req_beat_q.last      <= route_last;
      fetch_req_beat_q.data      <= r_data_q;
    end
  end

  // ==========================================================================
  // Read ready
  // ==========================================================================

  // RREADY stays high in reset while a beat is owed or an address is shown
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) axi_rready <= 1'b0;
    else axi_rready <= rst_n || !pending_none || axi_arvalid;
  end

  // Ordering is by the single ID, so RID and RLAST carry nothing new; the
  // checker compares RLAST with the tag FIFO.
  logic unused_r;
  assign unused_r = ^{axi_rid, axi_rlast, axi_rresp[0]};

endmodule
