// ============================================================================
// jlb_snet_node_formal.sv
// Formal harness for the ring node
// ============================================================================

module jlb_snet_node_formal
  import jlb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       dom_pwr_on,
    input ring_flit_t ring_in_flit,
    input ring_flit_t ep_node_tx_flit
);

  localparam logic [NodeW-1:0] NodeId = 4'd2;
  localparam int unsigned SeqW = 3;
  localparam int unsigned PendW = 4;
  localparam int unsigned LongestInsert = 6;
  localparam int unsigned PassInFlight = LongestInsert + 1;

  // Tag fields in the data word. The node reads only dst and op, so the low
  // bits carry the source, framing copies, the expected routing and a running
  // number of the word. Three bits of number are enough because at most seven
  // passing words are in flight (a_pass_in_flight), so a lost or repeated word
  // shows in the next.
  localparam int unsigned TagRing = 0;
  localparam int unsigned TagReal = 1;
  localparam int unsigned TagSop = 2;
  localparam int unsigned TagEop = 3;
  localparam int unsigned TagSeqLow = 4;
  localparam int unsigned TagSeqHigh = TagSeqLow + SeqW - 1;
  localparam int unsigned TagDeliver = TagSeqHigh + 1;
  localparam int unsigned TagRemove = TagDeliver + 1;
  localparam logic [NodeW-1:0] MemberMask = NodeW'(32'd1 << NodeId);
  localparam logic [NodeW-1:0] AboveMask = ~NodeW'((32'd2 << NodeId) - 32'd1);

  ring_flit_t ring_out_flit;
  ring_flit_t node_ep_rx_flit;
  logic       node_ep_tx_ready;

  jlb_snet_node #(
      .NodeId(NodeId)
  ) u_node (
      .clk             (clk),
      .rst_n           (rst_n),
      .dom_pwr_on      (dom_pwr_on),
      .ring_in_flit    (ring_in_flit),
      .ring_out_flit   (ring_out_flit),
      .node_ep_rx_flit (node_ep_rx_flit),
      .ep_node_tx_flit (ep_node_tx_flit),
      .node_ep_tx_ready(node_ep_tx_ready)
  );

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Ring input stream
  // ==========================================================================

  pkt_hdr_t            in_hdr;
  logic                in_open_q;
  logic                in_deliver_q;
  logic                in_remove_q;
  logic                in_group;
  logic                in_member;
  logic                in_deliver;
  logic                in_remove;
  logic     [SeqW-1:0] in_pass_seq_q;
  logic     [SeqW-1:0] in_deliver_seq_q;

  // Reference routing: a powered member gets the packet, and the highest
  // member of a group or the addressee of a unicast packet removes it
  assign in_hdr = pkt_hdr_t'(ring_in_flit.data);
  assign in_group = (in_hdr.op == OP_GWRITE) || (in_hdr.op == OP_GSYNC);
  assign in_member = in_group ? ((in_hdr.dst & MemberMask) != '0) : (in_hdr.dst == NodeId);
  assign in_deliver = ring_in_flit.sop ? (dom_pwr_on && in_member) : in_deliver_q;
  assign in_remove = ring_in_flit.sop ?
      (dom_pwr_on && in_member && (!in_group || ((in_hdr.dst & AboveMask) == '0))) : in_remove_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q        <= 1'b0;
      in_deliver_q     <= 1'b0;
      in_remove_q      <= 1'b0;
      in_pass_seq_q    <= '0;
      in_deliver_seq_q <= '0;
    end else if (ring_in_flit.valid) begin
      in_open_q    <= !ring_in_flit.eop;
      in_deliver_q <= in_deliver;
      in_remove_q  <= in_remove;
      if (in_remove) in_deliver_seq_q <= in_deliver_seq_q + 1'b1;
      else in_pass_seq_q <= in_pass_seq_q + 1'b1;
    end
  end

  always_comb begin
    if (ring_in_flit.valid) begin
      assume (ring_in_flit.sop == !in_open_q);
      assume (ring_in_flit.data[TagRing] && ring_in_flit.data[TagReal]);
      assume (ring_in_flit.data[TagSop] == ring_in_flit.sop);
      assume (ring_in_flit.data[TagEop] == ring_in_flit.eop);
      assume (ring_in_flit.data[TagDeliver] == in_deliver);
      assume (ring_in_flit.data[TagRemove] == in_remove);
      assume (ring_in_flit.data[TagSeqHigh:TagSeqLow] ==
              (in_remove ? in_deliver_seq_q : in_pass_seq_q));
    end
  end

  // ==========================================================================
  // Endpoint transmit queue
  // ==========================================================================

  // A packet is presented whole and popped sop..eop. The endpoint may still
  // drop it in mid-packet at any time, as an endpoint reset does.
  logic            tx_fire;
  logic            tx_open_q;
  logic            tx_abort;
  logic [     2:0] tx_words_q;
  logic [SeqW-1:0] tx_seq_q;
  logic [     1:0] abort_pending_q;

  assign tx_fire  = ep_node_tx_flit.valid && node_ep_tx_ready;
  assign tx_abort = tx_open_q && !ep_node_tx_flit.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q  <= 1'b0;
      tx_words_q <= '0;
      tx_seq_q   <= '0;
    end else begin
      if (tx_fire) begin
        tx_open_q  <= !ep_node_tx_flit.eop;
        tx_words_q <= ep_node_tx_flit.eop ? '0 : tx_words_q + 1'b1;
        tx_seq_q   <= tx_seq_q + 1'b1;
      end else if (tx_abort) begin
        tx_open_q  <= 1'b0;
        tx_words_q <= '0;
      end
    end
  end

  always_comb begin
    if (ep_node_tx_flit.valid) begin
      assume (ep_node_tx_flit.sop == !tx_open_q);
      assume (!ep_node_tx_flit.data[TagRing] && ep_node_tx_flit.data[TagReal]);
      assume (ep_node_tx_flit.data[TagSop] == ep_node_tx_flit.sop);
      assume (ep_node_tx_flit.data[TagEop] == ep_node_tx_flit.eop);
      assume (ep_node_tx_flit.data[TagSeqHigh:TagSeqLow] == tx_seq_q);
      if (tx_words_q == 3'(LongestInsert - 1)) assume (ep_node_tx_flit.eop);
    end
  end

  // ==========================================================================
  // Output bookkeeping
  // ==========================================================================

  logic                   out_open_q;
  logic                   out_inserted_q;
  logic                   out_is_ring;
  logic                   out_is_closing;
  logic       [ SeqW-1:0] out_pass_seq_q;
  logic       [ SeqW-1:0] out_tx_seq_q;
  logic       [PendW-1:0] pass_pending_q;
  logic                   pass_in;
  logic                   pass_out;
  ring_flit_t             rx_expected_q;

  assign out_is_ring = ring_out_flit.data[TagRing];
  assign out_is_closing = !out_is_ring && !ring_out_flit.data[TagReal];
  assign pass_in = ring_in_flit.valid && !in_remove;
  assign pass_out = ring_out_flit.valid && out_is_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q      <= 1'b0;
      out_inserted_q  <= 1'b0;
      out_pass_seq_q  <= '0;
      out_tx_seq_q    <= '0;
      pass_pending_q  <= '0;
      abort_pending_q <= '0;
      rx_expected_q   <= '0;
    end else begin
      if (ring_out_flit.valid) begin
        out_open_q     <= !ring_out_flit.eop;
        out_inserted_q <= !out_is_ring;
        if (out_is_ring) out_pass_seq_q <= out_pass_seq_q + 1'b1;
        else if (!out_is_closing) out_tx_seq_q <= out_tx_seq_q + 1'b1;
      end
      pass_pending_q <= pass_pending_q + PendW'(pass_in) - PendW'(pass_out);
      abort_pending_q <= abort_pending_q + 2'(tx_abort) - 2'(ring_out_flit.valid && out_is_closing);
      rx_expected_q <= (ring_in_flit.valid && in_deliver) ? ring_in_flit : '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // passing words leave in order, once, with their framing
      a_pass_order :
      assert (!pass_out || (ring_out_flit.data[TagSeqHigh:TagSeqLow] == out_pass_seq_q));
      a_pass_framing :
      assert (!pass_out || ((ring_out_flit.sop == ring_out_flit.data[TagSop]) &&
                                            (ring_out_flit.eop == ring_out_flit.data[TagEop])));
      a_pass_not_removed : assert (!pass_out || !ring_out_flit.data[TagRemove]);
      a_pass_in_flight : assert (pass_pending_q <= PendW'(PassInFlight));

      // delivered words reach the endpoint one cycle later, and a group
      // packet passed on by a lower member is also delivered to it
      a_rx_exact : assert (node_ep_rx_flit == rx_expected_q);
      a_rx_routing : assert (!node_ep_rx_flit.valid || node_ep_rx_flit.data[TagDeliver]);

      // inserted words leave in order, once, with their framing
      a_tx_order :
      assert (!(ring_out_flit.valid && !out_is_ring && !out_is_closing) ||
                           ((ring_out_flit.data[TagSeqHigh:TagSeqLow] == out_tx_seq_q) &&
                            (ring_out_flit.sop == ring_out_flit.data[TagSop]) &&
                            (ring_out_flit.eop == ring_out_flit.data[TagEop])));
      a_tx_in_flight : assert ((tx_seq_q - out_tx_seq_q) <= SeqW'(1));
      a_closing_only_after_abort :
      assert (!(ring_out_flit.valid && out_is_closing) ||
                                           ((abort_pending_q != '0) && ring_out_flit.eop &&
                                            !ring_out_flit.sop &&
                                            (ring_out_flit.data[TagRemove:TagRing] == '0)));

      // packets are never split or nested on the output
      a_out_framing : assert (!ring_out_flit.valid || (ring_out_flit.sop != out_open_q));
      a_out_not_split :
      assert (!(ring_out_flit.valid && out_open_q) || (out_is_ring != out_inserted_q));

      // bypass starts no insertion
      a_bypass_inserts_nothing : assert (dom_pwr_on || tx_open_q || !node_ep_tx_ready);
    end
  end

endmodule
