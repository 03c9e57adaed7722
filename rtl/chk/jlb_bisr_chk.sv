// ============================================================================
// jlb_bisr_chk.sv
// Assertions for the repair chain controller
// ============================================================================

module jlb_bisr_chk
  import jlb_pkg::*;
#(
    parameter int unsigned ImageLen  = RepairLenMax,
    parameter int unsigned ImageIdxW = RepairLenW
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ep_bisr_start_p,
    input logic                 ep_bisr_abort,
    input logic                 bisr_ep_busy,
    input logic                 bisr_ep_done_p,
    input logic                 bisr_ep_mismatch,
    input logic [ ImageLen-1:0] ep_bisr_image,
    input logic                 dom_rep_shift,
    input logic                 dom_rep_si,
    input logic                 dom_rep_update,
    input logic [          2:0] state_q,
    input logic [ImageIdxW-1:0] ep_bisr_len_m1,
    input logic                 compare_q,
    input logic                 bit_wrong
);

  localparam logic [2:0] StLoad = 3'd1;
  localparam logic [2:0] StFirst = 3'd2;
  localparam logic [2:0] StCheck = 3'd3;
  localparam logic [2:0] StTail = 3'd4;
  localparam int unsigned CountW = ImageIdxW + 2;

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Session record
  // ==========================================================================

  // Shift cycles and compares of the session, and whether it was aborted
  logic [CountW-1:0] shifts_q;
  logic [CountW-1:0] compares_q;
  logic              aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts_q   <= '0;
      compares_q <= '0;
      aborted_q  <= 1'b0;
    end else if (ep_bisr_start_p && !bisr_ep_busy) begin
      shifts_q   <= '0;
      compares_q <= '0;
      aborted_q  <= 1'b0;
    end else begin
      if (dom_rep_shift) begin
        shifts_q <= shifts_q + 1'b1;
      end
      if (compare_q) begin
        compares_q <= compares_q + 1'b1;
      end
      if (ep_bisr_abort) begin
        aborted_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Image held through a session
  // ==========================================================================

  // The controller keeps no copy of the image, so the endpoint must hold it
  a_image_held :
  assert property (@(posedge clk) disable iff (in_reset_q) bisr_ep_busy |-> $stable(
      ep_bisr_image
  ) && $stable(
      ep_bisr_len_m1
  ))
  else $error("jlb_bisr: image or length changed during a session");

  // ==========================================================================
  // Chain ports
  // ==========================================================================

  a_shift_while_busy :
  assert property (@(posedge clk) disable iff (in_reset_q) dom_rep_shift |-> bisr_ep_busy)
  else $error("jlb_bisr: shift while not busy");

  a_si_quiet :
  assert property (@(posedge clk) disable iff (in_reset_q) !dom_rep_shift |-> !dom_rep_si)
  else $error("jlb_bisr: serial input high outside a shift cycle");

  a_update_after_full_match :
  assert property (@(posedge clk) disable iff (in_reset_q) dom_rep_update |->
    !bisr_ep_mismatch && !aborted_q &&
    (shifts_q == CountW'(2) * (CountW'(ep_bisr_len_m1) + 1'b1)) &&
    (compares_q == CountW'(ep_bisr_len_m1) + 1'b1) &&
    $past(
      dom_rep_shift, 3
  ) && !$past(
      dom_rep_shift, 2
  ))
  else $error("jlb_bisr: update without a full matching readback");

  a_update_single :
  assert property (@(posedge clk) disable iff (in_reset_q) dom_rep_update |=> !dom_rep_update)
  else $error("jlb_bisr: update longer than one cycle");

  a_abort_stops :
  assert property (@(posedge clk) disable iff (in_reset_q) ep_bisr_abort |=>
    !dom_rep_shift && !dom_rep_si && !dom_rep_update && !bisr_ep_busy && !bisr_ep_done_p)
  else $error("jlb_bisr: chain or busy active after abort");

  a_no_update_after_abort :
  assert property (@(posedge clk) disable iff (in_reset_q) aborted_q |-> !dom_rep_update)
  else $error("jlb_bisr: update in an aborted session");

  a_shift_count :
  assert property (@(posedge clk) disable iff (in_reset_q)
    bisr_ep_busy |-> shifts_q <= CountW'(2) * (CountW'(ep_bisr_len_m1) + 1'b1))
  else $error("jlb_bisr: more than two passes of shifts");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_update :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_rep_update);
  c_readback_mismatch :
  cover property (@(posedge clk) disable iff (in_reset_q) bit_wrong && !bisr_ep_mismatch);
  c_done_after_mismatch :
  cover property (@(posedge clk) disable iff (in_reset_q) bisr_ep_done_p && bisr_ep_mismatch);
  c_length_one :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_rep_update && (ep_bisr_len_m1 == '0));
  c_length_max :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_rep_update && (ep_bisr_len_m1 == '1));
  c_abort_load :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_bisr_abort && (state_q == StLoad));
  c_abort_first_pass :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_bisr_abort && (state_q == StFirst));
  c_abort_check_pass :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_bisr_abort && (state_q == StCheck));
  c_abort_tail :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_bisr_abort && (state_q == StTail));

endmodule

bind jlb_bisr jlb_bisr_chk #(
    .ImageLen (ImageLen),
    .ImageIdxW(ImageIdxW)
) u_jlb_bisr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ep_bisr_start_p (ep_bisr_start_p),
    .ep_bisr_abort   (ep_bisr_abort),
    .bisr_ep_busy    (bisr_ep_busy),
    .bisr_ep_done_p  (bisr_ep_done_p),
    .bisr_ep_mismatch(bisr_ep_mismatch),
    .ep_bisr_image   (ep_bisr_image),
    .dom_rep_shift   (dom_rep_shift),
    .dom_rep_si      (dom_rep_si),
    .dom_rep_update  (dom_rep_update),
    .state_q         (state_q),
    .ep_bisr_len_m1  (ep_bisr_len_m1),
    .compare_q       (compare_q),
    .bit_wrong       (bit_wrong)
);
