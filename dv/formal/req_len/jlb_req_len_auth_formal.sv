// ============================================================================
// jlb_req_len_auth_formal.sv
// Formal harness for unlock engine ring request lengths
// ============================================================================

module jlb_req_len_auth_formal
  import jlb_pkg::*;
  import jlb_auth_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tap_reset,
    input logic                   cmd_valid,
    input auth_cmd_t              cmd,
    input logic                   reply_ready,
    input logic                   trng_valid,
    input logic      [BlockW-1:0] trng_data,
    input logic                   otp_key_valid,
    input logic      [  KeyW-1:0] otp_key,
    input logic                   host_req_ready,
    input logic                   host_cpl_valid,
    input chan_cpl_t              host_cpl,
    input logic                   sched_busy
);

  // ==========================================================================
  // Both resets in the first cycle, the engine reset at any time after
  // ==========================================================================

  logic por_n = 1'b0;

  always_ff @(posedge clk) por_n <= 1'b1;

  always_comb begin
    if (!por_n) assume (!rst_n);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

`include "jlb_auth_engine_inst.svh"

  // ==========================================================================
  // Request channel
  // ==========================================================================

  jlb_req_len_mon u_mon (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(host_req_valid),
      .req_ready(host_req_ready),
      .req_last (host_req_last),
      .req_data (host_req_data)
  );

  logic unused_outputs;
  assign unused_outputs = ^{cmd_ready, reply_valid, reply, trng_ready, relock_p, unlocked,
                            lockout, fail_count};

endmodule
