// ============================================================================
// jlb_ep_buf_chk.sv
// Assertions for the endpoint seed and golden buffers
// ============================================================================

module jlb_ep_buf_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       buf_push,
    input logic       buf_pop,
    input logic       buf_flush,
    input logic       buf_full,
    input logic [1:0] count_q
);

  // ==========================================================================
  // Depth
  // ==========================================================================

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2)
  else $error("buffer above its depth");

  // ==========================================================================
  // Push to a full buffer
  // ==========================================================================

  a_push_full_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_push && buf_full && !buf_pop && !buf_flush) |=> (count_q == 2'd2))
  else $error("push to a full buffer changed its count");

  a_push_full_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_push && buf_full && buf_pop && !buf_flush) |=> (count_q == 2'd1))
  else $error("push to a full buffer applied with a pop");

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) buf_flush |=> (count_q == 2'd0))
  else $error("flush left entries");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) buf_full && !buf_flush);
  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) buf_push && buf_pop);
  c_flush_not_empty :
  cover property (@(posedge clk) disable iff (!rst_n) buf_flush && (count_q != 2'd0));

endmodule

bind jlb_ep_buf jlb_ep_buf_chk u_jlb_ep_buf_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .buf_push (buf_push),
    .buf_pop  (buf_pop),
    .buf_flush(buf_flush),
    .buf_full (buf_full),
    .count_q  (count_q)
);
