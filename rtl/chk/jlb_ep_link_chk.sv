// ============================================================================
// jlb_ep_link_chk.sv
// Assertions for the endpoint link layer
// ============================================================================

module jlb_ep_link_chk
  import jlb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rx_end,
    input logic                   desc_full,
    input logic                   rx_middle,
    input logic                   rx_write,
    input logic       [ LenW-1:0] rx_words_q,
    input logic       [      5:0] rx_used,
    input logic                   decide,
    input logic                   crc_ok,
    input logic       [ SeqW-1:0] expected_q,
    input logic                   write_word_valid,
    input logic                   event_o_valid,
    input logic                   slot_alloc,
    input logic                   do_nack,
    input logic       [      2:0] tx_count,
    input logic                   tx_empty,
    input logic                   head_ready,
    input logic                   status_hdr_pop,
    input logic                   offer_status,
    input logic                   offer_slot,
    input logic                   status_pend_q,
    input logic                   tx_valid,
    input logic                   tx_sop,
    input logic                   tx_eop,
    input logic                   node_ep_tx_ready,
    input logic                   link_ep_wr_valid,
    input logic                   link_ep_rd_valid,
    input pkt_op_e                rx_op,
    input pkt_op_e                tx_op,
    input logic                   tx_pop,
    input logic                   tx_trailer,
    input resp_code_e             tx_code,
    input logic       [NodeW-1:0] ep_id,
    // verilator lint_off UNUSEDSIGNAL
    input pkt_hdr_t               head_hdr,          // src and addr are not routed
    input logic       [ LenW-1:0] head_words,
    input logic       [ SeqW-1:0] group_expected_q,
    input logic       [ SeqW-1:0] ack_q,
    input logic       [ SeqW-1:0] group_ack_q,
    input pkt_hdr_t               tx_hdr,            // only the acknowledgements are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic                   link_ep_wr_group,
    input logic                   link_ep_wr_last
);

  // ==========================================================================
  // Receive buffer and descriptors
  // ==========================================================================

  a_rx_buffer_depth :
  assert property (@(posedge clk) disable iff (!rst_n) rx_used <= 6'd32)
  else $error("receive buffer above its depth");

  a_rx_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_middle && (rx_words_q != LenW'(MaxPayload))) |-> rx_write)
  else $error("payload word lost for lack of buffer room");

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> !desc_full)
  else $error("packet lost for lack of a descriptor");

  // ==========================================================================
  // Bad CRC changes nothing
  // ==========================================================================

  a_bad_crc_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) (decide && !crc_ok) |=> $stable(
      expected_q
  ) && $stable(
      group_expected_q
  ) && !event_o_valid && !link_ep_wr_valid && !link_ep_rd_valid)
  else $error("state changed on a bad-CRC packet");

  a_bad_crc_nack :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decide && !crc_ok && (tx_count != 3'd4)) |-> do_nack && slot_alloc)
  else $error("bad-CRC packet not answered with NACK");

  a_stream_not_decide :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_word_valid && decide && !crc_ok))
  else $error("bad-CRC packet started a write");

  // ==========================================================================
  // Group receive rules
  // ==========================================================================

  logic            ref_group;
  logic            ref_group_good;
  logic [SeqW-1:0] ref_group_distance;
  logic            ref_gsync;
  logic            ref_gwrite_due;
  logic            ref_gwrite_dup;
  logic            ref_group_out_of_seq;
  logic            ref_group_applied;
  logic            ref_group_synced_q;

  // Reference decision from the descriptor fields alone
  assign ref_group = (head_hdr.op == OP_GWRITE) || (head_hdr.op == OP_GSYNC);
  assign ref_group_good = decide && crc_ok && ref_group &&
      ((head_hdr.dst & (NodeW'(1) << ep_id)) != '0) &&
      (head_words == ((head_hdr.op == OP_GWRITE) ? head_hdr.len : LenW'(0)));
  assign ref_group_distance = head_hdr.seq - group_expected_q;
  assign ref_gsync = ref_group_good && (head_hdr.op == OP_GSYNC);
  assign ref_gwrite_due = ref_group_good && ref_group_synced_q && (head_hdr.op == OP_GWRITE) &&
      (ref_group_distance == '0);
  assign ref_gwrite_dup = ref_group_good && ref_group_synced_q && (head_hdr.op == OP_GWRITE) &&
      ref_group_distance[SeqW-1];
  assign ref_group_out_of_seq = ref_group_good && ref_group_synced_q &&
      (head_hdr.op == OP_GWRITE) &&
      (ref_group_distance != '0) && !ref_group_distance[SeqW-1];
  assign ref_group_applied = ref_gsync || ref_gwrite_due;

  // ==========================================================================
  // Nothing applied before the first SYNC or GSYNC
  // ==========================================================================

  logic ref_sync;
  logic ref_unicast_synced_q;
  logic ref_unsynced_request;
  logic ref_unsynced_gwrite;

  assign ref_sync = decide && crc_ok && (head_hdr.op == OP_SYNC) && (head_hdr.dst == ep_id) &&
      (head_words == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_unicast_synced_q <= 1'b0;
    end else if (ref_sync) begin
      ref_unicast_synced_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_group_synced_q <= 1'b0;
    end else if (ref_gsync) begin
      ref_group_synced_q <= 1'b1;
    end
  end

  assign ref_unsynced_request = decide && crc_ok && !ref_unicast_synced_q &&
      (head_hdr.op inside {OP_WRITE, OP_READ});
  assign ref_unsynced_gwrite = decide && crc_ok && !ref_group_synced_q &&
      (head_hdr.op == OP_GWRITE);

  a_unsynced_request_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_unsynced_request |-> !slot_alloc ##1 !link_ep_wr_valid && !event_o_valid &&
      $stable(
      expected_q
  ) && $stable(
      group_expected_q
  ))
  else $error("WRITE or READ taken before the first SYNC");

  a_unsynced_gwrite_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_unsynced_gwrite |-> !slot_alloc ##1 !link_ep_wr_valid && !event_o_valid &&
      $stable(
      expected_q
  ) && $stable(
      group_expected_q
  ))
  else $error("GWRITE taken before the first GSYNC");

  a_unsynced_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid |-> (link_ep_wr_group ? ref_group_synced_q : ref_unicast_synced_q))
  else $error("register write before the stream was synchronized");

  a_group_sync :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gsync |=> group_expected_q == $past(
      head_hdr.seq
  ) + SeqW'(1))
  else $error("GSYNC did not set the group expected seq");

  a_group_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gwrite_due |=> group_expected_q == $past(
      group_expected_q
  ) + SeqW'(1))
  else $error("group write in sequence did not advance the group expected seq");

  a_group_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_gwrite_due && (head_hdr.len != '0) |=> link_ep_wr_valid && link_ep_wr_group)
  else $error("group write in sequence not applied");

  a_group_expected_only_applied :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_group_applied |=> $stable(
      group_expected_q
  ))
  else $error("group expected seq moved without an applied GSYNC or GWRITE");

  a_unicast_expected_not_group :
  assert property (@(posedge clk) disable iff (!rst_n) decide && ref_group |=> $stable(expected_q))
  else $error("group request moved the per-destination expected seq");

  a_group_duplicate_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_gwrite_dup |=> !link_ep_wr_valid && event_o_valid)
  else $error("duplicate group write applied or not acknowledged");

  a_group_out_of_seq_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_group_out_of_seq |-> !slot_alloc ##1 !link_ep_wr_valid && !event_o_valid)
  else $error("out-of-sequence group write applied or answered");

  a_group_not_member_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && crc_ok && ref_group && !ref_group_good |-> !slot_alloc ##1
      !link_ep_wr_valid && !event_o_valid)
  else $error("malformed group request applied or answered");

  a_group_flag_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && crc_ok && !ref_group |=> !link_ep_wr_group)
  else $error("per-destination write presented as a group write");

  a_group_flag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && !link_ep_wr_last |=> $stable(
      link_ep_wr_group
  ))
  else $error("group flag changed inside a write");

  a_group_flag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) link_ep_wr_group |-> link_ep_wr_valid)
  else $error("group flag without a write word");

  // NACK and STATUS carry both acknowledgements, RDATA neither
  a_response_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pop && tx_sop && (tx_op inside {OP_NACK, OP_STATUS}) |->
      (tx_hdr.seq == ack_q) && (tx_hdr.addr == RegAddrW'(group_ack_q)))
  else $error("response header does not carry both acknowledgements");

  a_rdata_addr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pop && tx_sop && (tx_op == OP_RDATA) |-> (tx_hdr.addr == '0))
  else $error("RDATA carries a non-zero address");

  // ==========================================================================
  // Transmit queue
  // ==========================================================================

  a_tx_depth :
  assert property (@(posedge clk) disable iff (!rst_n) tx_count <= 3'd4)
  else $error("transmit queue above its depth");

  a_status_after_slots :
  assert property (@(posedge clk) disable iff (!rst_n) status_hdr_pop |-> tx_empty)
  else $error("STATUS left ahead of a waiting RDATA or NACK");

  a_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !(offer_status && offer_slot))
  else $error("STATUS and slot offered together");

  a_status_offer_pending :
  assert property (@(posedge clk) disable iff (!rst_n) offer_status |-> status_pend_q)
  else $error("STATUS offered with none pending");

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> tx_valid)
  else $error("ready RDATA or NACK not offered");

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && node_ep_tx_ready && !tx_eop) |=>
      tx_valid && !tx_sop)
  else $error("bubble inside a transmitted packet");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic rx_good;
  logic rx_bad;
  logic tx_start;
  logic tx_end;

  assign rx_good  = decide && crc_ok;
  assign rx_bad   = decide && !crc_ok;
  assign tx_start = tx_pop && tx_sop;
  assign tx_end   = tx_pop && tx_trailer;

  // Requests taken and requests with a CRC error
  c_rx_write :
  cover property (@(posedge clk) disable iff (!rst_n) rx_good && (rx_op == OP_WRITE));
  c_rx_read :
  cover property (@(posedge clk) disable iff (!rst_n) rx_good && (rx_op == OP_READ));
  c_rx_sync :
  cover property (@(posedge clk) disable iff (!rst_n) rx_good && (rx_op == OP_SYNC));
  c_rx_crc_write :
  cover property (@(posedge clk) disable iff (!rst_n) rx_bad && (rx_op == OP_WRITE));
  c_rx_crc_read :
  cover property (@(posedge clk) disable iff (!rst_n) rx_bad && (rx_op == OP_READ));
  c_rx_crc_sync :
  cover property (@(posedge clk) disable iff (!rst_n) rx_bad && (rx_op == OP_SYNC));

  // Group requests by case
  c_rx_gsync :
  cover property (@(posedge clk) disable iff (!rst_n) ref_gsync);
  c_rx_gwrite_applied :
  cover property (@(posedge clk) disable iff (!rst_n) ref_gwrite_due);
  c_rx_gwrite_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ref_gwrite_dup);
  c_rx_gwrite_out_of_seq :
  cover property (@(posedge clk) disable iff (!rst_n) ref_group_out_of_seq);
  c_rx_crc_group :
  cover property (@(posedge clk) disable iff (!rst_n) rx_bad && ref_group);
  c_rx_gwrite_multi_word :
  cover property (@(posedge clk) disable iff (!rst_n) ref_gwrite_due && (head_hdr.len > 5'd1));
  c_rx_write_unsynced :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_unsynced_request && (head_hdr.op == OP_WRITE));
  c_rx_read_unsynced :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_unsynced_request && (head_hdr.op == OP_READ));
  c_rx_gwrite_unsynced :
  cover property (@(posedge clk) disable iff (!rst_n) ref_unsynced_gwrite);
  c_rx_gwrite_unsynced_seq0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_unsynced_gwrite && (head_hdr.seq == group_expected_q));
  c_tx_nack_group_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_start && (tx_op == OP_NACK) && (group_ack_q != '0));

  // Responses sent
  c_tx_status :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && (tx_op == OP_STATUS));
  c_tx_nack :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && (tx_op == OP_NACK));
  c_tx_rdata :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && (tx_op == OP_RDATA));

  // Response codes sent in a trailer
  c_code_ok :
  cover property (@(posedge clk) disable iff (!rst_n) tx_end && (tx_code == RESP_OK));
  c_code_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) tx_end && (tx_code == RESP_OVERFLOW));
  c_code_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tx_end && (tx_code == RESP_BUSY));
  c_code_bad_addr :
  cover property (@(posedge clk) disable iff (!rst_n) tx_end && (tx_code == RESP_BAD_ADDR));
  c_code_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tx_end && (tx_code == RESP_REFUSED));
  // RESP_BAD_LEN is unreachable by design, proved by req_len_ctx, req_len_auth,
  // req_len_tx and req_len_win: requesters send served lengths, the host keeps them

  // Transmit queue
  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) tx_count == 3'd4);
  c_status_waits :
  cover property (@(posedge clk) disable iff (!rst_n) status_pend_q && head_ready);

endmodule

bind jlb_ep_link jlb_ep_link_chk u_jlb_ep_link_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_end          (rx_end),
    .desc_full       (desc_full),
    .rx_middle       (rx_middle),
    .rx_write        (rx_write),
    .rx_words_q      (rx_words_q),
    .rx_used         (rx_used),
    .decide          (decide),
    .crc_ok          (desc_head.crc_ok),
    .expected_q      (expected_q),
    .write_word_valid(write_word_valid),
    .event_o_valid   (event_o_q.valid),
    .slot_alloc      (slot_alloc),
    .do_nack         (do_nack),
    .tx_count        (tx_wr_ptr_q - tx_rd_ptr_q),
    .tx_empty        (tx_empty),
    .head_ready      (head_ready),
    .status_hdr_pop  (status_hdr_pop),
    .offer_status    (offer_status),
    .offer_slot      (offer_slot),
    .status_pend_q   (status_pend_q),
    .tx_valid        (ep_node_tx_flit.valid),
    .tx_sop          (ep_node_tx_flit.sop),
    .tx_eop          (ep_node_tx_flit.eop),
    .node_ep_tx_ready(node_ep_tx_ready),
    .link_ep_wr_valid(link_ep_wr_valid),
    .link_ep_rd_valid(link_ep_rd_valid),
    .rx_op           (head_hdr.op),
    .tx_op           (tx_hdr.op),
    .tx_pop          (tx_pop),
    .tx_trailer      (tx_trailer),
    .tx_code         (tx_code),
    .ep_id           (ep_id),
    .head_hdr        (head_hdr),
    .head_words      (desc_head.words),
    .group_expected_q(group_expected_q),
    .ack_q           (ack_q),
    .group_ack_q     (group_ack_q),
    .tx_hdr          (tx_hdr),
    .link_ep_wr_group(link_ep_wr_group),
    .link_ep_wr_last (link_ep_wr_last)
);
