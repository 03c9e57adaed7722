// ============================================================================
// jlb_rst_sample_chk.sv
// Assertions for the sampled reset synchronizer
// ============================================================================

module jlb_rst_sample_chk (
    input logic clk,
    input logic rst_async_n,
    input logic rst_req_n,
    input logic rst_sync_n
);

  // Request at the last two edges, cleared with the asynchronous reset
  logic [1:0] request_q;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) request_q <= '0;
    else request_q <= {request_q[0], rst_req_n};
  end

  // The output is the request of two edges before, in both directions
  a_follow_request :
  assert property (@(posedge clk) rst_sync_n == request_q[1])
  else $error("jlb_rst_sample: output does not follow the request two edges late");

  // Low at every edge that sees the asynchronous reset low
  a_async_clear :
  assert property (@(posedge clk) !rst_async_n |-> !rst_sync_n)
  else $error("jlb_rst_sample: output high while the asynchronous reset is low");

endmodule

bind jlb_rst_sample jlb_rst_sample_chk u_rst_sample_chk (
    .clk        (clk),
    .rst_async_n(rst_async_n),
    .rst_req_n  (rst_req_n),
    .rst_sync_n (rst_sync_n)
);
