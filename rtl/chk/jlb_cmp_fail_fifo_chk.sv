// ============================================================================
// jlb_cmp_fail_fifo_chk.sv
// Assertions for the fail log FIFO
// ============================================================================

module jlb_cmp_fail_fifo_chk
  import jlb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear_p,
    input logic                  push_p,
    input logic                  push,
    input logic                  pop,
    input logic [FailCountW-1:0] count_q,
    input logic [FailIndexW-1:0] write_index_q,
    input logic [FailIndexW-1:0] read_index_q
);

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (in_reset_q) count_q <= FailCountW'(FailFifoDepth))
  else $error("jlb_cmp_fail_fifo: count above depth");

  a_count_matches_indices :
  assert property (@(posedge clk) disable iff (in_reset_q)
    FailIndexW'(count_q) == FailIndexW'(write_index_q - read_index_q))
  else $error("jlb_cmp_fail_fifo: count differs from the index distance");

  a_push_not_full :
  assert property (@(posedge clk) disable iff (in_reset_q)
    push_p |-> count_q != FailCountW'(FailFifoDepth))
  else $error("jlb_cmp_fail_fifo: push offered while full");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (in_reset_q) pop |-> count_q != '0)
  else $error("jlb_cmp_fail_fifo: pop while empty");

  a_empty_after_clear :
  assert property (@(posedge clk) disable iff (in_reset_q)
    clear_p |=> (count_q == '0) && (write_index_q == '0) && (read_index_q == '0))
  else $error("jlb_cmp_fail_fifo: not empty after clear");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (in_reset_q) push && pop);
  c_full :
  cover property (@(posedge clk) disable iff (in_reset_q) count_q == FailCountW'(FailFifoDepth));
  c_clear_not_empty :
  cover property (@(posedge clk) disable iff (in_reset_q) clear_p && (count_q != '0));

endmodule

bind jlb_cmp_fail_fifo jlb_cmp_fail_fifo_chk u_jlb_cmp_fail_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear_p      (clear_p),
    .push_p       (push_p),
    .push         (push),
    .pop          (pop),
    .count_q      (count_q),
    .write_index_q(write_index_q),
    .read_index_q (read_index_q)
);
