// ============================================================================
// jlb_cmp_chk.sv
// Assertions for compaction, signature and compare
// ============================================================================

module jlb_cmp_chk
  import jlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ep_seq_start_p,
    input logic ep_seq_abort,
    input logic seq_cmp_unload_p,
    input logic ep_cmp_golden_valid,
    input logic misr_update,
    input logic snapshot_take,
    input logic snapshot_wait_q,
    input logic pop_q,
    input logic fail_push,
    input logic fail_full,
    input logic cmp_ep_idle,
    input logic ep_cmp_window_reset,
    input logic mismatch,
    input logic overflow_q,
    input logic compare_q,
    input logic compare_fail_q
);

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  a_misr_on_unload_slot :
  assert property (@(posedge clk) disable iff (in_reset_q) misr_update |-> $past(
      seq_cmp_unload_p, 2
  ) && !ep_seq_abort)
  else $error("jlb_cmp: MISR update outside an unload slot");

  a_no_misr_after_abort :
  assert property (@(posedge clk) disable iff (in_reset_q) $past(ep_seq_abort) |-> !misr_update)
  else $error("jlb_cmp: MISR update after abort");

  a_snapshot_not_overwritten :
  assert property (@(posedge clk) disable iff (in_reset_q)
    snapshot_take |-> !snapshot_wait_q && !pop_q)
  else $error("jlb_cmp: snapshot overwritten before its compare");

  a_pop_with_golden :
  assert property (@(posedge clk) disable iff (in_reset_q) pop_q |-> $past(
      ep_cmp_golden_valid
  ) && ($past(
      snapshot_wait_q
  ) || $past(
      snapshot_take
  )))
  else $error("jlb_cmp: golden popped without a golden entry or snapshot");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (in_reset_q) fail_push |-> !fail_full)
  else $error("jlb_cmp: fail log pushed while full");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_seq_start_p)
    cmp_ep_idle |-> !snapshot_wait_q && !pop_q)
  else $error("jlb_cmp: idle with a compare pending");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Window modes and compare results
  c_window_cumulative :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_take && !ep_cmp_window_reset);
  c_window_reset :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_take && ep_cmp_window_reset);
  c_window_pass :
  cover property (@(posedge clk) disable iff (in_reset_q) compare_q && !compare_fail_q);
  c_window_fail :
  cover property (@(posedge clk) disable iff (in_reset_q) compare_q && compare_fail_q);
  c_golden_late :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_wait_q && !ep_cmp_golden_valid);

  // Fail log overflow
  c_fail_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) pop_q && mismatch && fail_full && !overflow_q);
  c_fail_after_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) pop_q && mismatch && overflow_q);

  // Abort with a window signature still waiting for its golden entry
  c_abort_drops_snapshot :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_seq_abort && snapshot_wait_q);

endmodule

bind jlb_cmp jlb_cmp_chk u_jlb_cmp_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ep_seq_start_p     (ep_seq_start_p),
    .ep_seq_abort       (ep_seq_abort),
    .seq_cmp_unload_p   (seq_cmp_unload_p),
    .ep_cmp_golden_valid(ep_cmp_golden_valid),
    .misr_update        (misr_update),
    .snapshot_take      (snapshot_take),
    .snapshot_wait_q    (snapshot_wait_q),
    .pop_q              (pop_q),
    .fail_push          (fail_push),
    .fail_full          (fail_full),
    .cmp_ep_idle        (cmp_ep_idle),
    .ep_cmp_window_reset(ep_cmp_window_reset),
    .mismatch           (mismatch),
    .overflow_q         (overflow_q),
    .compare_q          (compare_q),
    .compare_fail_q     (compare_fail_q)
);
