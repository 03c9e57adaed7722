// ============================================================================
// jlb_auth.sv
// JTAG unlock and external ring access
// ============================================================================

module jlb_auth
  import jlb_pkg::*;
  import jlb_auth_pkg::*;
#(
    parameter logic [31:0] IdCode = DefaultIdcode
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   por_n,
    input  logic                   tck,
    input  logic                   trst_n,
    input  logic                   jtag_tms,
    input  logic                   jtag_tdi,
    output logic                   jtag_tdo,
    output logic                   jtag_tdo_en,
    input  logic                   trng_valid,
    output logic                   trng_ready,
    input  logic      [BlockW-1:0] trng_data,
    input  logic                   otp_key_valid,
    input  logic      [  KeyW-1:0] otp_key,
    output logic                   auth_host_req_valid,
    output logic                   auth_host_req_last,
    output logic      [ RingW-1:0] auth_host_req_data,
    input  logic                   host_auth_req_ready,
    input  logic                   host_auth_cpl_valid,
    input  chan_cpl_t              host_auth_cpl,
    input  logic                   sched_auth_busy,
    output logic                   auth_sched_relock_p,
    output logic                   auth_regs_unlocked,
    output logic                   auth_regs_lockout,
    output logic      [       1:0] auth_regs_fail_count
);

  // ==========================================================================
  // Resets
  // ==========================================================================

  logic engine_rst_n;
  logic tap_rst_clk_n;
  logic tap_up_clk;
  logic tck_rst_n;
  logic engine_rst_tck_n;
  logic engine_up_tck;

  // rst_n is sampled rather than applied asynchronously, so the logic that
  // feeds the failure count and lockout only changes on clock edges. Those
  // flops keep their state across rst_n.
  jlb_rst_sample u_engine_rst_sync (
      .clk        (clk),
      .rst_async_n(por_n),
      .rst_req_n  (rst_n),
      .rst_sync_n (engine_rst_n)
  );

  // The TAP is reset by trst_n and by por_n, so a power-on reset alone also
  // takes the TAP to Test-Logic-Reset and drops jtag_tdo_en. por_n comes
  // from the chip and is released at any phase of tck, so its release is
  // synchronized to tck. Otherwise two state bits could leave reset on
  // different edges with TMS low and put the TAP out of step with the tester.
  logic por_tck_n;
  logic tap_rst_n;

  jlb_rst_sync u_por_tck_sync (
      .clk        (tck),
      .rst_async_n(por_n),
      .rst_sync_n (por_tck_n)
  );

  assign tap_rst_n = trst_n && por_tck_n;

  // TAP reset seen on clk, stretched so that a short trst_n pulse is kept
  jlb_rst_sync u_tap_rst_clk (
      .clk        (clk),
      .rst_async_n(tap_rst_n),
      .rst_sync_n (tap_rst_clk_n)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_tap_up_sync (
      .clk     (clk),
      .rst_n   (engine_rst_n),
      .async_in(tap_rst_clk_n),
      .sync_out(tap_up_clk)
  );

  // Release synchronizer for the tck side behind the TAP
  jlb_rst_sync u_tck_rst_sync (
      .clk        (tck),
      .rst_async_n(tap_rst_n),
      .rst_sync_n (tck_rst_n)
  );

  // Engine reset seen on tck
  jlb_rst_sync u_engine_rst_tck (
      .clk        (tck),
      .rst_async_n(engine_rst_n),
      .rst_sync_n (engine_rst_tck_n)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_engine_up_sync (
      .clk     (tck),
      .rst_n   (tck_rst_n),
      .async_in(engine_rst_tck_n),
      .sync_out(engine_up_tck)
  );

  // ==========================================================================
  // TAP
  // ==========================================================================

  logic        tap_cmd_valid;
  logic        tap_cmd_ready;
  auth_cmd_t   tap_cmd;
  logic        tap_reply_valid;
  logic        tap_reply_ready;
  auth_reply_t tap_reply;

  jlb_auth_tap #(
      .IdCode(IdCode)
  ) u_tap (
      .tck                   (tck),
      .trst_n                (tap_rst_n),
      .tck_rst_n             (tck_rst_n),
      .engine_up             (engine_up_tck),
      .jtag_tms              (jtag_tms),
      .jtag_tdi              (jtag_tdi),
      .jtag_tdo              (jtag_tdo),
      .jtag_tdo_en           (jtag_tdo_en),
      .tap_engine_cmd_valid  (tap_cmd_valid),
      .tap_engine_cmd_ready  (tap_cmd_ready),
      .tap_engine_cmd        (tap_cmd),
      .engine_tap_reply_valid(tap_reply_valid),
      .engine_tap_reply_ready(tap_reply_ready),
      .engine_tap_reply      (tap_reply)
  );

  // ==========================================================================
  // Crossings
  // ==========================================================================

  logic        engine_cmd_valid;
  logic        engine_cmd_ready;
  auth_cmd_t   engine_cmd;
  logic        engine_reply_valid;
  logic        engine_reply_ready;
  auth_reply_t engine_reply;

  // A transfer lost to a reset of either side is recovered through the
  // reset views above, so the drop pulses are not used.
  // verilator lint_off UNUSEDSIGNAL
  logic        cmd_drop_p;
  logic        reply_drop_p;
  // verilator lint_on UNUSEDSIGNAL

  jlb_cdc_hs #(
      .Width($bits(auth_cmd_t))
  ) u_cmd_cdc (
      .src_clk   (tck),
      .src_rst_n (tck_rst_n),
      .src_valid (tap_cmd_valid),
      .src_ready (tap_cmd_ready),
      .src_data  (tap_cmd),
      .src_drop_p(cmd_drop_p),
      .dst_clk   (clk),
      .dst_rst_n (engine_rst_n),
      .dst_valid (engine_cmd_valid),
      .dst_ready (engine_cmd_ready),
      .dst_data  (engine_cmd)
  );

  jlb_cdc_hs #(
      .Width($bits(auth_reply_t))
  ) u_reply_cdc (
      .src_clk   (clk),
      .src_rst_n (engine_rst_n),
      .src_valid (engine_reply_valid),
      .src_ready (engine_reply_ready),
      .src_data  (engine_reply),
      .src_drop_p(reply_drop_p),
      .dst_clk   (tck),
      .dst_rst_n (tck_rst_n),
      .dst_valid (tap_reply_valid),
      .dst_ready (tap_reply_ready),
      .dst_data  (tap_reply)
  );

  // ==========================================================================
  // Unlock engine
  // ==========================================================================

  // The engine sees the controller reset two cycles late, so its handshake
  // outputs are gated here to accept nothing once the reset is asserted
  logic engine_trng_ready;
  logic engine_host_req_valid;

  assign trng_ready          = engine_trng_ready && rst_n;
  assign auth_host_req_valid = engine_host_req_valid && rst_n;

  jlb_auth_engine u_engine (
      .clk                   (clk),
      .rst_n                 (engine_rst_n),
      .por_n                 (por_n),
      .tap_engine_reset      (!tap_up_clk),
      .tap_engine_cmd_valid  (engine_cmd_valid),
      .tap_engine_cmd_ready  (engine_cmd_ready),
      .tap_engine_cmd        (engine_cmd),
      .engine_tap_reply_valid(engine_reply_valid),
      .engine_tap_reply_ready(engine_reply_ready),
      .engine_tap_reply      (engine_reply),
      .trng_valid            (trng_valid),
      .trng_ready            (engine_trng_ready),
      .trng_data             (trng_data),
      .otp_key_valid         (otp_key_valid),
      .otp_key               (otp_key),
      .auth_host_req_valid   (engine_host_req_valid),
      .auth_host_req_last    (auth_host_req_last),
      .auth_host_req_data    (auth_host_req_data),
      .host_auth_req_ready   (host_auth_req_ready),
      .host_auth_cpl_valid   (host_auth_cpl_valid),
      .host_auth_cpl         (host_auth_cpl),
      .sched_auth_busy       (sched_auth_busy),
      .auth_sched_relock_p   (auth_sched_relock_p),
      .auth_regs_unlocked    (auth_regs_unlocked),
      .auth_regs_lockout     (auth_regs_lockout),
      .auth_regs_fail_count  (auth_regs_fail_count)
  );

endmodule
