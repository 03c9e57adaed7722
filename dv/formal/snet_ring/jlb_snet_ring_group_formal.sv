// ============================================================================
// jlb_snet_ring_group_formal.sv
// Formal harness for group writes to two members
// ============================================================================

// The host's group channel is replaced by a small sender written from the
// group rules of the specification, so the proof does not depend on the host.
module jlb_snet_ring_group_formal
  import jlb_pkg::*;
#(
    parameter int unsigned Writes          = 3,
    parameter int unsigned GroupWindow     = 2,
    parameter int unsigned ResponseTimeout = 24,
    parameter bit          CleanRing       = 1'b0,
    parameter int unsigned CompleteCycle   = 60,
    parameter int unsigned Links           = 3
) (
    input logic                  clk,
    input logic [Links-1:0]      corrupt,
    input logic [Links-1:0][4:0] corrupt_bit,
    input logic                  corrupt_stop
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Members = 2;
  localparam logic [NodeW-1:0] MemberMask = 4'b0011;
  localparam int unsigned TagW = 3;
  localparam int unsigned CountW = 2;
  localparam int unsigned TimerW = 8;
  localparam int unsigned CycleW = 8;
  localparam logic [RegAddrW-1:0] WriteAddr = 11'h024;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // ==========================================================================
  // Group sender
  // ==========================================================================

  // Entry 0 of the stream is GSYNC(0) and entry n is the GWRITE with seq n,
  // whose payload word carries n - 1 as its tag. A GSYNC is a barrier, so
  // nothing more is admitted until it retires.
  logic       [  SeqW-1:0] base_q;  // seq of the oldest entry outstanding
  logic       [  SeqW-1:0] next_q;  // seq of the next entry to admit
  logic       [  SeqW-1:0] send_q;  // seq of the next entry to send
  logic       [  SeqW-1:0] cur_q;  // seq of the packet being sent
  logic       [       1:0] word_q;  // word of the packet being sent
  logic                    busy_q;
  logic       [TimerW-1:0] timer_q;
  logic                    resend_q;
  logic       [  SeqW-1:0] resend_seq_q;
  logic       [  CrcW-1:0] tx_crc_q;
  logic       [CountW-1:0] outstanding;
  logic                    admit;
  logic       [  SeqW-1:0] send_next;
  logic                    start;
  logic       [  SeqW-1:0] tx_seq;
  logic                    is_sync;
  pkt_hdr_t                tx_hdr;
  logic       [ RingW-1:0] tx_word;
  logic                    tx_last;
  ring_flit_t              host_ring_flit;
  logic                    retire;

  assign outstanding = CountW'(next_q - base_q);
  assign admit = (next_q <= SeqW'(Writes)) && (outstanding < CountW'(GroupWindow)) &&
      !((base_q == '0) && (outstanding != '0));

  // A resend takes effect at the next packet boundary
  always_comb begin
    send_next = send_q;
    if (resend_q) begin
      send_next = (SeqW'(resend_seq_q - base_q) < SeqW'(outstanding)) ? resend_seq_q : base_q;
    end else if (SeqW'(send_q - base_q) > SeqW'(outstanding)) begin
      send_next = base_q;
    end
  end

  assign start   = !busy_q && (send_next != next_q);
  assign tx_seq  = start ? send_next : cur_q;
  assign is_sync = (tx_seq == '0);

  always_comb begin
    tx_hdr = '0;
    tx_hdr.dst = MemberMask;
    tx_hdr.src = HostNode;
    tx_hdr.op = is_sync ? OP_GSYNC : OP_GWRITE;
    tx_hdr.seq = tx_seq;
    tx_hdr.len = is_sync ? LenW'(0) : LenW'(1);
    tx_hdr.addr = is_sync ? '0 : WriteAddr;
  end

  // Header, payload for a GWRITE, then the trailer with RESP_OK
  always_comb begin
    tx_last = 1'b0;
    if (!busy_q) begin
      tx_word = tx_hdr;
    end else if ((word_q == 2'd1) && !is_sync) begin
      tx_word = RingW'(tx_seq - SeqW'(1));
    end else begin
      tx_word = {RESP_OK, crc16_step(tx_crc_q, {RESP_OK, 16'h0000}, RespCodeW)};
      tx_last = 1'b1;
    end
    host_ring_flit = '0;
    host_ring_flit.valid = start || busy_q;
    host_ring_flit.sop = start;
    host_ring_flit.eop = busy_q && tx_last;
    host_ring_flit.data = tx_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      word_q   <= '0;
      cur_q    <= '0;
      tx_crc_q <= CrcInit;
    end else if (start) begin
      busy_q   <= 1'b1;
      word_q   <= 2'd1;
      cur_q    <= send_next;
      tx_crc_q <= crc16_step(CrcInit, tx_word, RingW);
    end else if (busy_q && tx_last) begin
      busy_q <= 1'b0;
      word_q <= '0;
    end else if (busy_q) begin
      word_q   <= word_q + 1'b1;
      tx_crc_q <= crc16_step(tx_crc_q, tx_word, RingW);
    end
  end

  // ==========================================================================
  // Ring with corrupting links
  // ==========================================================================

  // Each link flips at most one data bit per packet, and a packet crosses at
  // most three links, so CRC-16 detects every corruption.
  ring_flit_t [Links-1:0] link_in;
  ring_flit_t [Links-1:0] link_out;
  logic       [Links-1:0] link_hit_q;
  logic                   stopped_q;
  logic                   stopped;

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

  ring_flit_t [Members-1:0]               node_ring_out;
  ring_flit_t [Members-1:0]               node_rx_flit;
  ring_flit_t [Members-1:0]               ep_tx_flit;
  logic       [Members-1:0]               ep_tx_ready;
  logic       [Members-1:0]               wr_valid;
  logic       [Members-1:0]               wr_last;
  logic       [Members-1:0]               wr_group;
  logic       [Members-1:0][RegAddrW-1:0] wr_addr;
  logic       [Members-1:0][   RingW-1:0] wr_data;
  ring_flit_t                             ring_host_flit;

  assign link_in[0] = host_ring_flit;
  assign link_in[1] = node_ring_out[0];
  assign link_in[2] = node_ring_out[1];
  assign ring_host_flit = link_out[2];

  for (genvar p = 0; p < Members; p++) begin : g_ep
    logic                rd_valid;
    logic [RegAddrW-1:0] rd_addr;
    logic [         2:0] rd_len;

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
        .link_ep_wr_group    (wr_group[p]),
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
  // Responses at the host
  // ==========================================================================

  pkt_hdr_t                         rx_hdr_q;
  logic     [   CrcW-1:0]           rx_crc_q;
  logic                             rx_open_q;
  pkt_hdr_t                         rx_hdr;
  logic                             rx_good;
  logic     [   SeqW-1:0]           rx_gack;
  logic                             rx_member;
  logic     [Members-1:0]           counted_q;
  logic     [Members-1:0][SeqW-1:0] ack_q;
  logic     [Members-1:0]           passed;
  logic                             group_returned_q;

  assign rx_hdr = pkt_hdr_t'(ring_host_flit.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hdr_q  <= '0;
      rx_crc_q  <= CrcInit;
      rx_open_q <= 1'b0;
    end else if (ring_host_flit.valid && ring_host_flit.sop) begin
      rx_hdr_q  <= rx_hdr;
      rx_crc_q  <= crc16_step(CrcInit, ring_host_flit.data, RingW);
      rx_open_q <= !ring_host_flit.eop;
    end else if (ring_host_flit.valid && !ring_host_flit.eop) begin
      rx_crc_q <= crc16_step(rx_crc_q, ring_host_flit.data, RingW);
    end else if (ring_host_flit.valid) begin
      rx_open_q <= 1'b0;
    end
  end

  // A good STATUS or NACK of a member carries its group acknowledgement
  assign rx_good = ring_host_flit.valid && ring_host_flit.eop && !ring_host_flit.sop &&
      rx_open_q && (crc16_step(
      rx_crc_q, ring_host_flit.data, RespCodeW
  ) == ring_host_flit.data[CrcW-1:0]) && ((rx_hdr_q.op == OP_STATUS) || (rx_hdr_q.op == OP_NACK));
  assign rx_member = (rx_hdr_q.src < NodeW'(Members));
  assign rx_gack = rx_hdr_q.addr[SeqW-1:0];

  // An acknowledgement counts once the member has reported GSYNC(0) + 1
  for (genvar p = 0; p < Members; p++) begin : g_ack
    logic from_here;

    assign from_here = rx_good && rx_member && (rx_hdr_q.src[0] == 1'(p));
    assign passed[p] = counted_q[p] && (SeqW'(ack_q[p] - base_q) >= SeqW'(1)) &&
        (SeqW'(ack_q[p] - base_q) <= SeqW'(outstanding));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counted_q[p] <= 1'b0;
        ack_q[p]     <= '0;
      end else if (from_here && (counted_q[p] || (rx_gack == SeqW'(1)))) begin
        counted_q[p] <= 1'b1;
        ack_q[p]     <= rx_gack;
      end
    end
  end

  // ==========================================================================
  // Window, retirement and resend
  // ==========================================================================

  logic            nack_resend;
  logic [SeqW-1:0] nack_from;
  logic            timeout;

  assign retire = (outstanding != '0) && (passed == '1);

  // A NACK from a counted member resends from its acknowledgement, and any
  // other NACK from the oldest entry
  always_comb begin
    nack_resend = rx_good && rx_member && (rx_hdr_q.op == OP_NACK) && (outstanding != '0);
    nack_from   = base_q;
    if (counted_q[rx_hdr_q.src[0]] && (SeqW'(rx_gack - base_q) < SeqW'(outstanding)))
      nack_from = rx_gack;
  end

  assign timeout = (outstanding != '0) && (timer_q == TimerW'(ResponseTimeout));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (retire) begin
      base_q <= base_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (admit) begin
      next_q <= next_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (retire || (outstanding == '0) || timeout) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_q     <= 1'b0;
      resend_seq_q <= '0;
    end else if (nack_resend || timeout) begin
      resend_q     <= 1'b1;
      resend_seq_q <= timeout ? base_q : nack_from;
    end else if (!busy_q) begin
      resend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q <= '0;
    end else if (start) begin
      send_q <= send_next + 1'b1;
    end else if (!busy_q) begin
      send_q <= send_next;
    end
  end

  // ==========================================================================
  // Application bookkeeping
  // ==========================================================================

  logic [Members-1:0][TagW-1:0] applied_next_q;
  logic [Members-1:0][TagW-1:0] wr_tag;
  logic [   TagW-1:0]           admitted;
  logic                         host_group_word;
  logic                         out_group_q;

  assign admitted = (next_q == '0) ? '0 : TagW'(next_q - SeqW'(1));

  for (genvar p = 0; p < Members; p++) begin : g_book
    assign wr_tag[p] = wr_data[p][TagW-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_next_q[p] <= '0;
      end else if (wr_valid[p]) begin
        applied_next_q[p] <= wr_tag[p] + 1'b1;
      end
    end
  end

  // Group words on the link from the last member to the host
  pkt_hdr_t out_hdr;

  assign out_hdr = pkt_hdr_t'(link_in[2].data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_group_q <= 1'b0;
    end else if (link_in[2].valid && link_in[2].sop) begin
      out_group_q <= is_group_op(out_hdr.op);
    end
  end

  assign host_group_word = link_in[2].valid && (link_in[2].sop ? is_group_op(
      out_hdr.op
  ) : out_group_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar p = 0; p < Members; p++) begin : g_prop
    always_comb begin
      if (rst_n) begin
        // every member applies each group write once, in order, only if sent
        a_group_write_flag : assert (!wr_valid[p] || wr_group[p]);
        a_group_once_in_order : assert (!wr_valid[p] || (wr_tag[p] == applied_next_q[p]));
        a_group_only_sent : assert (!wr_valid[p] || (wr_tag[p] < admitted));
        a_group_single_word : assert (!wr_valid[p] || (wr_last[p] && (wr_addr[p] == WriteAddr)));
      end
    end
  end

  // On the clean ring the highest member removes every group packet and both
  // members have applied every write by CompleteCycle
  if (CleanRing) begin : g_clean
    always_comb begin
      if (rst_n) begin
        a_group_removed_by_last : assert (!host_group_word);
        a_group_complete :
        assert ((cycle_q < CycleW'(CompleteCycle)) ||
                ((applied_next_q[0] == TagW'(Writes)) && (applied_next_q[1] == TagW'(Writes))));
      end
    end
  end

`ifndef FORMAL
  // ==========================================================================
  // The same properties as concurrent assertions for the simulator
  // ==========================================================================

  for (genvar p = 0; p < Members; p++) begin : g_sva
    a_group_applied_c :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] |-> wr_group[p] && (wr_tag[p] == applied_next_q[p]) && (wr_tag[p] < admitted)
        && wr_last[p] && (wr_addr[p] == WriteAddr))
    else $error("member %0d applied group tag %0d, expected %0d", p, wr_tag[p], applied_next_q[p]);
  end

  if (CleanRing) begin : g_clean_sva
    a_group_removed_by_last_c :
    assert property (@(posedge clk) disable iff (!rst_n) !host_group_word)
    else $error("group word on the link from the last member to the host");

    a_group_complete_c :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cycle_q >= CycleW'(CompleteCycle)) |->
        (applied_next_q[0] == TagW'(Writes)) && (applied_next_q[1] == TagW'(Writes)))
    else $error("group writes not applied by both members by cycle %0d", CompleteCycle);
  end
`endif

endmodule
