// =============================================================================
// tb_ring_fault.sv
// Bit-flip fault injector and packet hold on one ring link
// =============================================================================

module tb_ring_fault
  import jlb_pkg::*;
  import tb_ring_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  fault_cfg_t fault_cfg,
    input  ring_flit_t in_flit,
    output ring_flit_t out_flit,
    output logic       fault_hit_p
);

  pkt_hdr_t             header;
  logic                 request;
  logic     [NodeW-1:0] node;
  int                   words;
  int                   target_new;
  logic     [      4:0] bit_new;
  logic                 active;
  int                   target;
  int                   index;
  logic     [      4:0] bit_sel;
  logic                 done_now;
  logic                 flip;

  logic     [     31:0] roll_rate_q;
  logic     [     31:0] roll_word_q;
  logic     [     31:0] roll_bit_q;
  logic                 active_q;
  int                   target_q;
  int                   index_q;
  logic     [      4:0] bit_q;
  logic                 done_q;

  // ===========================================================================
  // Packet hold, set by a test
  // ===========================================================================

  // With hold_arm set the next response of hold_src with opcode hold_op is
  // kept off the link until hold_release. The released packet and the words
  // that arrive behind it leave through a queue, so the link stays framed.
  localparam int QueueWords = 64;

  bit                   hold_arm;
  logic     [NodeW-1:0] hold_src;
  pkt_op_e              hold_op;
  bit                   hold_release;
  bit                   held;
  int                   hold_captures;

  ring_flit_t           flipped;
  ring_flit_t           keep_words [MaxPacketWords];
  int                   keep_count;
  bit                   keeping;
  bit                   keep_now;
  ring_flit_t           queue      [QueueWords];
  int                   queue_head;
  int                   queue_count;

  // ===========================================================================
  // Packet choice at the header, flip of one chosen word
  // ===========================================================================

  always_comb begin
    header = pkt_hdr_t'(in_flit.data);
    request = is_request(header.op) || is_group_op(header.op);
    node = request ? header.dst : header.src;
    words = packet_words(header);
    fault_hit_p = fault_cfg.enable && in_flit.valid && in_flit.sop &&
        fault_cfg.op_mask[header.op] && fault_cfg.node_mask[node] &&
        (fault_cfg.len_match == 0 || fault_cfg.len_match == header.len) &&
        (fault_cfg.always_hit || roll_rate_q[15:0] < fault_cfg.rate);

    case (fault_cfg.place)
      PlaceHeader: target_new = 0;
      PlacePayload: target_new = (words > 2) ? 1 + int'(roll_word_q % 32'(words - 2)) : words - 1;
      PlaceTrailer: target_new = words - 1;
      default: target_new = int'(roll_word_q % 32'(words));
    endcase
    bit_new = fault_cfg.fixed_bit ? fault_cfg.bit_index : roll_bit_q[4:0];

    active = in_flit.sop ? fault_hit_p : active_q;
    target = in_flit.sop ? target_new : target_q;
    index = in_flit.sop ? 0 : index_q;
    bit_sel = in_flit.sop ? bit_new : bit_q;
    done_now = in_flit.sop ? 1'b0 : done_q;

    // A corrupted length field can end the packet early, so the trailer takes the flip then
    flip = in_flit.valid && active && !done_now && (index == target || in_flit.eop);

    flipped = in_flit;
    if (flip) flipped.data[bit_sel] = ~in_flit.data[bit_sel];

    keep_now = in_flit.valid && (keeping || (in_flit.sop && hold_arm && !held &&
        !request && header.src == hold_src && header.op == hold_op));
    if (queue_count > 0) out_flit = queue[queue_head];
    else if (keep_now) out_flit = '0;
    else out_flit = flipped;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      target_q <= 0;
      index_q <= 0;
      bit_q <= '0;
      done_q <= 1'b0;
    end else begin
      roll_rate_q <= $urandom;
      roll_word_q <= $urandom;
      roll_bit_q  <= $urandom;
      if (in_flit.valid) begin
        active_q <= active && !in_flit.eop;
        target_q <= target;
        index_q <= index + 1;
        bit_q <= bit_sel;
        done_q <= done_now || flip;
      end
    end
  end

  // State is written with nonblocking assignments, because out_flit follows
  // it combinationally into the next stage's flops
  always @(posedge clk or negedge rst_n) begin
    int head;
    int count;
    if (!rst_n) begin
      keeping     <= 1'b0;
      keep_count  <= 0;
      held        <= 1'b0;
      queue_head  <= 0;
      queue_count <= 0;
    end else begin
      head  = queue_head;
      count = queue_count;

      // Words behind a released packet wait in the queue
      if (count > 0) begin
        head = (head + 1) % QueueWords;
        count--;
        if (in_flit.valid && !keep_now) begin
          queue[(head + count) % QueueWords] <= flipped;
          count++;
        end
      end

      if (keep_now) begin
        keep_words[keep_count] <= flipped;
        keep_count <= keep_count + 1;
        keeping <= !in_flit.eop;
        if (in_flit.eop) begin
          held <= 1'b1;
          hold_arm = 1'b0;
          hold_captures++;
        end
      end

      if (hold_release && held && !in_flit.valid && count == 0) begin
        for (int k = 0; k < keep_count; k++) queue[(head + k) % QueueWords] <= keep_words[k];
        count = keep_count;
        keep_count <= 0;
        held <= 1'b0;
        hold_release = 1'b0;
      end
      if (count >= QueueWords) $error("hold queue overflow");
      queue_head  <= head;
      queue_count <= count;
    end
  end

  // ===========================================================================
  // Link framing
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) in_flit.sop |-> in_flit.valid)
  else $error("sop without valid");

  assert property (@(posedge clk) disable iff (!rst_n) in_flit.eop |-> in_flit.valid)
  else $error("eop without valid");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_flit.valid))
  else $error("link valid unknown");

endmodule
