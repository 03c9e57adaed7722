// ============================================================================
// jlb_rst_sample.sv
// Reset synchronizer with a sampled reset request
// ============================================================================

module jlb_rst_sample (
    input  logic clk,
    input  logic rst_async_n,
    input  logic rst_req_n,
    output logic rst_sync_n
);

  localparam int unsigned Stages = 2;

  // rst_async_n clears the stages at once. rst_req_n is taken as data, so it
  // asserts and releases the output on clock edges only.
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] stage_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], rst_req_n};
    end
  end

  assign rst_sync_n = stage_q[Stages-1];

endmodule
