// =============================================================================
// tb_ring_hold.sv
// Ring link stage that keeps one packet back
// =============================================================================

module tb_ring_hold
  import jlb_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  ring_flit_t in_flit,
    output ring_flit_t out_flit
);

  // ===========================================================================
  // Control, set by the test
  // ===========================================================================

  // The next packet that matches is kept, or discarded with drop set. A
  // request matches by dst, a response by src and, with gack_match set, by
  // its group acknowledgement.
  bit                arm;
  bit                drop;
  pkt_op_e           match_op;
  logic  [NodeW-1:0] match_node;
  bit                gack_match;
  logic  [ SeqW-1:0] match_gack;
  bit                release_req;

  // ===========================================================================
  // State read by the test
  // ===========================================================================

  ring_flit_t        held_words  [$];
  pkt_hdr_t          held_header;
  bit                held;
  int                captures;
  int                drops;
  int                releases;

  ring_flit_t        out_queue   [$];
  bit                capturing;
  bit                dropping;
  bit                out_open;

  function automatic bit is_target(pkt_hdr_t header);
    resp_addr_t response_addr;

    response_addr = resp_addr_t'(header.addr);
    if (header.op != match_op) return 1'b0;
    if (header.op == OP_STATUS || header.op == OP_NACK || header.op == OP_RDATA)
      return header.src == match_node && (!gack_match || response_addr.gack == match_gack);
    return header.dst == match_node;
  endfunction

  // ===========================================================================
  // One registered stage with a queue behind it
  // ===========================================================================

  // Every word passes through the queue, so a released packet goes out at a
  // packet boundary and the words behind it wait, as on a longer link.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_queue.delete();
      held_words.delete();
      held      = 1'b0;
      capturing = 1'b0;
      dropping  = 1'b0;
      out_open  = 1'b0;
      out_flit <= '0;
    end else begin
      if (in_flit.valid) begin
        if (in_flit.sop && arm && !held && is_target(pkt_hdr_t'(in_flit.data))) begin
          arm       = 1'b0;
          capturing = 1'b1;
          dropping  = drop;
          if (!drop) held_header = pkt_hdr_t'(in_flit.data);
        end
        if (capturing) begin
          if (!dropping) held_words.push_back(in_flit);
          if (in_flit.eop) begin
            capturing = 1'b0;
            if (dropping) drops++;
            else begin
              held = 1'b1;
              captures++;
            end
          end
        end else begin
          out_queue.push_back(in_flit);
        end
      end

      if (release_req && held && !out_open) begin
        for (int k = held_words.size() - 1; k >= 0; k--) out_queue.push_front(held_words[k]);
        held_words.delete();
        held        = 1'b0;
        release_req = 1'b0;
        releases++;
      end

      if (out_queue.size() > 0) begin
        out_flit <= out_queue[0];
        out_open = !out_queue[0].eop;
        void'(out_queue.pop_front());
      end else begin
        out_flit <= '0;
      end
    end
  end

endmodule
