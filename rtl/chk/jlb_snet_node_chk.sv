// ============================================================================
// jlb_snet_node_chk.sv
// Assertions for the ring node
// ============================================================================

module jlb_snet_node_chk
  import jlb_pkg::*;
#(
    parameter logic [NodeW-1:0] NodeId = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             dom_pwr_on,
    input ring_flit_t       ring_in_flit,
    input ring_flit_t       ring_out_flit,
    input ring_flit_t       node_ep_rx_flit,
    input ring_flit_t       ep_node_tx_flit,
    input logic             node_ep_tx_ready,
    input logic       [3:0] fifo_count,
    input logic             fifo_push,
    input logic             fifo_pop,
    input logic             insert_q,
    input logic             in_pass
);

  // ==========================================================================
  // Framing per link
  // ==========================================================================

  logic in_packet_q;
  logic out_packet_q;
  logic rx_packet_q;
  logic tx_packet_q;
  logic tx_fire;

  assign tx_fire = node_ep_tx_ready && ep_node_tx_flit.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q  <= 1'b0;
      out_packet_q <= 1'b0;
      rx_packet_q  <= 1'b0;
      tx_packet_q  <= 1'b0;
    end else begin
      if (ring_in_flit.valid) in_packet_q <= !ring_in_flit.eop;
      if (ring_out_flit.valid) out_packet_q <= !ring_out_flit.eop;
      if (node_ep_rx_flit.valid) rx_packet_q <= !node_ep_rx_flit.eop;
      if (tx_fire) tx_packet_q <= !ep_node_tx_flit.eop;
      else if (!insert_q) tx_packet_q <= 1'b0;
    end
  end

  // The input framing is the upstream node's or the host's promise
  a_in_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_in_flit.valid |-> ring_in_flit.sop != in_packet_q)
  else $error("ring input framing broken");

  // A sop inside an open packet would be an insertion inside a passing packet
  a_out_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_flit.valid |-> ring_out_flit.sop != out_packet_q)
  else $error("ring output framing broken");

  a_rx_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_ep_rx_flit.valid |-> node_ep_rx_flit.sop != rx_packet_q)
  else $error("delivered packet framing broken");

  // ==========================================================================
  // Endpoint transmit handshake
  // ==========================================================================

  logic     [LenW-1:0] tx_words_q;
  // verilator lint_off UNUSEDSIGNAL
  pkt_hdr_t            tx_header_q;  // only len is compared
  // verilator lint_on UNUSEDSIGNAL
  pkt_hdr_t            tx_header;

  assign tx_header = pkt_hdr_t'(ep_node_tx_flit.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_words_q  <= '0;
      tx_header_q <= '0;
    end else if (tx_fire) begin
      if (ep_node_tx_flit.sop) begin
        tx_words_q  <= '0;
        tx_header_q <= tx_header;
      end else if (!ep_node_tx_flit.eop) begin
        tx_words_q <= tx_words_q + 1'b1;
      end
    end
  end

  a_tx_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_fire |-> ep_node_tx_flit.sop != tx_packet_q)
  else $error("endpoint transmit framing broken");

  a_tx_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      dom_pwr_on && tx_fire && !ep_node_tx_flit.eop |=> ep_node_tx_flit.valid || !dom_pwr_on)
  else $error("endpoint presented a packet that was not fully buffered");

  a_tx_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_fire && ep_node_tx_flit.eop && !ep_node_tx_flit.sop |->
      tx_words_q == tx_header_q.len)
  else $error("inserted packet length does not match its header");

  a_tx_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_fire && ep_node_tx_flit.sop |->
      tx_header.dst == HostNode)
  else $error("inserted packet is not addressed to the host");

  // ==========================================================================
  // Insertion FIFO and bypass
  // ==========================================================================

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count <= 4'd8 && !(fifo_count == 4'd8 && fifo_push && !fifo_pop))
  else $error("insertion FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0)
  else $error("insertion FIFO underflow");

  a_insert_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(insert_q) |-> $past(fifo_count) == '0)
  else $error("insertion started before the FIFO drained");

  a_bypass_delivers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dom_pwr_on && ring_in_flit.valid && ring_in_flit.sop |=> !node_ep_rx_flit.valid)
  else $error("node delivered a packet while its domain is powered down");

  a_bypass_inserts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dom_pwr_on && !insert_q |-> !node_ep_tx_ready)
  else $error("node started an insertion while its domain is powered down");

  // ==========================================================================
  // Passing, delivered and inserted words
  // ==========================================================================

  localparam int unsigned PassInFlight = 7;
  localparam ring_flit_t ClosingWord = '{valid: 1'b1, sop: 1'b0, eop: 1'b1, data: '0};

  localparam logic [NodeW-1:0] MemberMask = NodeW'(32'd1 << NodeId);
  localparam logic [NodeW-1:0] AboveMask = ~NodeW'((32'd2 << NodeId) - 32'd1);

  // verilator lint_off UNUSEDSIGNAL
  pkt_hdr_t    in_hdr;  // only dst and op are needed to route
  // verilator lint_on UNUSEDSIGNAL
  logic        in_group;
  logic        in_member;
  logic        in_highest;
  logic        in_deliver_q;
  logic        in_deliver;
  logic        in_remove_q;
  logic        in_remove;
  logic        in_group_q;
  logic        in_member_q;
  logic        in_highest_q;
  ring_flit_t  rx_expected_q;
  ring_flit_t  pass_shadow_q                                  [$];
  ring_flit_t  pass_head;
  int unsigned pass_size;
  logic        out_from_tx_q;
  logic        out_closing_q;
  ring_flit_t  tx_word_q;
  logic        out_inserted_q;
  logic        out_inserted;

  // Reference routing of the header, held to the end of the packet
  assign in_hdr = pkt_hdr_t'(ring_in_flit.data);
  assign in_group = ring_in_flit.sop ? (in_hdr.op inside {OP_GWRITE, OP_GSYNC}) : in_group_q;
  assign in_member = ring_in_flit.sop ?
      (in_group ? ((in_hdr.dst & MemberMask) != '0) : (in_hdr.dst == NodeId)) : in_member_q;
  assign in_highest = ring_in_flit.sop ? ((in_hdr.dst & AboveMask) == '0) : in_highest_q;
  assign in_deliver = ring_in_flit.sop ? (dom_pwr_on && in_member) : in_deliver_q;
  assign in_remove = ring_in_flit.sop ?
      (dom_pwr_on && in_member && (!in_group || in_highest)) : in_remove_q;
  assign out_inserted = out_from_tx_q || out_closing_q;

  // An output word was inserted if the endpoint was popped, or the open
  // insertion was closed, in the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_deliver_q   <= 1'b0;
      in_remove_q    <= 1'b0;
      in_group_q     <= 1'b0;
      in_member_q    <= 1'b0;
      in_highest_q   <= 1'b0;
      rx_expected_q  <= '0;
      out_from_tx_q  <= 1'b0;
      out_closing_q  <= 1'b0;
      tx_word_q      <= '0;
      out_inserted_q <= 1'b0;
      pass_shadow_q.delete();
    end else begin
      if (ring_in_flit.valid) begin
        in_deliver_q <= in_deliver;
        in_remove_q  <= in_remove;
        in_group_q   <= in_group;
        in_member_q  <= in_member;
        in_highest_q <= in_highest;
      end
      rx_expected_q <= (ring_in_flit.valid && in_deliver) ? ring_in_flit : '0;
      out_from_tx_q <= tx_fire;
      out_closing_q <= insert_q && !ep_node_tx_flit.valid;
      tx_word_q     <= ep_node_tx_flit;
      if (ring_out_flit.valid) out_inserted_q <= out_inserted;
      if (ring_out_flit.valid && !out_inserted && (pass_shadow_q.size() != 0)) begin
        void'(pass_shadow_q.pop_front());
      end
      if (ring_in_flit.valid && !in_remove) begin
        pass_shadow_q.push_back(ring_in_flit);
      end
    end
  end

  always_comb begin
    pass_size = pass_shadow_q.size();
    pass_head = (pass_size != 0) ? pass_shadow_q[0] : '0;
  end

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_flit.valid && !out_inserted |-> (pass_size != 0) && (ring_out_flit == pass_head))
  else $error("passing word lost, duplicated or out of order");

  a_pass_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pass_size <= PassInFlight)
  else $error("too many passing words held in the node");

  a_rx_exact :
  assert property (@(posedge clk) disable iff (!rst_n) node_ep_rx_flit == rx_expected_q)
  else $error("delivered word differs from the ring input");

  a_tx_word :
  assert property (@(posedge clk) disable iff (!rst_n) out_from_tx_q |-> ring_out_flit == tx_word_q)
  else $error("inserted word changed on the ring");

  a_closing_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_closing_q |-> ring_out_flit == ClosingWord)
  else $error("dropped insertion not closed by a zero end word");

  a_out_not_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_flit.valid && out_packet_q |-> out_inserted == out_inserted_q)
  else $error("packet split by a word of another packet");

  // ==========================================================================
  // Group packets
  // ==========================================================================

  logic group_word;

  assign group_word = ring_in_flit.valid && in_group;

  // Each word is judged by the decision taken on its header (in_deliver),
  // because dom_pwr_on may fall or rise inside a packet.
  a_group_last_member_removes :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_word && in_deliver && in_highest |-> !in_pass)
  else $error("highest group member passed a group packet");

  a_group_lower_member_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_word && in_member && !in_highest |-> in_pass)
  else $error("lower group member removed a group packet");

  a_group_other_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_word && !in_deliver |-> in_pass)
  else $error("group packet removed by a node that is not a powered member");

  a_group_member_delivers :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_word && in_deliver |=> node_ep_rx_flit == $past(
      ring_in_flit
  ))
  else $error("group packet not delivered to a powered member");

  a_group_other_no_delivery :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_word && !in_deliver |=> !node_ep_rx_flit.valid)
  else $error("group packet delivered to a node that is not a powered member");

  a_pass_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ring_in_flit.valid |-> in_pass == !in_remove)
  else $error("node passed or removed a word against its routing rule");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_bypass_powered_down :
  cover property (@(posedge clk) disable iff (!rst_n) !dom_pwr_on && ring_in_flit.valid);
  c_insert_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      dom_pwr_on && ep_node_tx_flit.valid && !node_ep_tx_ready);
  c_fifo_used :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_push && (fifo_count != '0));

  // Group packet routing at the header
  logic group_header;

  assign group_header = group_word && ring_in_flit.sop;

  c_group_delivered_removed :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_header && dom_pwr_on && in_member && in_highest);
  c_group_delivered_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_header && dom_pwr_on && in_member && !in_highest);
  c_group_passed_other :
  cover property (@(posedge clk) disable iff (!rst_n) group_header && !in_member);
  c_group_passed_powered_down :
  cover property (@(posedge clk) disable iff (!rst_n) group_header && !dom_pwr_on && in_member);
  c_group_inserted_around :
  cover property (@(posedge clk) disable iff (!rst_n) group_word && insert_q && in_pass);

endmodule

bind jlb_snet_node jlb_snet_node_chk #(
    .NodeId(NodeId)
) u_jlb_snet_node_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .dom_pwr_on      (dom_pwr_on),
    .ring_in_flit    (ring_in_flit),
    .ring_out_flit   (ring_out_flit),
    .node_ep_rx_flit (node_ep_rx_flit),
    .ep_node_tx_flit (ep_node_tx_flit),
    .node_ep_tx_ready(node_ep_tx_ready),
    .fifo_count      (fifo_count_q),
    .fifo_push       (fifo_push),
    .fifo_pop        (fifo_pop),
    .insert_q        (insert_q),
    .in_pass         (in_pass)
);
