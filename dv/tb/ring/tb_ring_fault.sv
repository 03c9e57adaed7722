// =============================================================================
// tb_ring_fault.sv
// Bit-flip fault injector on one ring link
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

    out_flit = in_flit;
    if (flip) out_flit.data[bit_sel] = ~in_flit.data[bit_sel];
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
