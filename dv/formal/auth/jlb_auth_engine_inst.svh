// ============================================================================
// jlb_auth_engine_inst.svh
// Unlock engine under proof and its output nets
// ============================================================================

// Included in the body of a proof harness whose inputs carry the names used
// below, with por_n made by the harness.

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
