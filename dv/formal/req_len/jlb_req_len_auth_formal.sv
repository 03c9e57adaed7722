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

  logic                    cmd_ready;
  logic                    reply_valid;
  auth_reply_t             reply;
  logic                    trng_ready;
  logic                    host_req_valid;
  logic                    host_req_last;
  logic        [RingW-1:0] host_req_data;
  logic                    relock_p;
  logic                    unlocked;
  logic                    lockout;
  logic        [      1:0] fail_count;

  jlb_auth_engine u_engine (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .por_n                 (por_n),
      .tap_engine_reset      (tap_reset),
      .tap_engine_cmd_valid  (cmd_valid),
      .tap_engine_cmd_ready  (cmd_ready),
      .tap_engine_cmd        (cmd),
      .engine_tap_reply_valid(reply_valid),
      .engine_tap_reply_ready(reply_ready),
      .engine_tap_reply      (reply),
      .trng_valid            (trng_valid),
      .trng_ready            (trng_ready),
      .trng_data             (trng_data),
      .otp_key_valid         (otp_key_valid),
      .otp_key               (otp_key),
      .auth_host_req_valid   (host_req_valid),
      .auth_host_req_last    (host_req_last),
      .auth_host_req_data    (host_req_data),
      .host_auth_req_ready   (host_req_ready),
      .host_auth_cpl_valid   (host_cpl_valid),
      .host_auth_cpl         (host_cpl),
      .sched_auth_busy       (sched_busy),
      .auth_sched_relock_p   (relock_p),
      .auth_regs_unlocked    (unlocked),
      .auth_regs_lockout     (lockout),
      .auth_regs_fail_count  (fail_count)
  );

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
