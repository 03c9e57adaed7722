// ============================================================================
// jlb_auth_unlock_formal.sv
// Formal harness for the unlock engine and cipher
// ============================================================================

module jlb_auth_unlock_formal
  import jlb_pkg::*;
  import jlb_auth_pkg::*;
#(
    parameter bit TapPaced = 1'b0
) (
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
  // Power-on reset in the first cycle only, the engine reset at any time
  // ==========================================================================

  logic por_n = 1'b0;

  always_ff @(posedge clk) por_n <= 1'b1;

  // The engine reset comes from a synchronizer clocked by clk and reset by
  // por_n, so it is low with por_n and otherwise changes only at an edge
  always_comb begin
    if (!por_n) assume (!rst_n);
  end

  // One device key
  logic [KeyW-1:0] key_q;

  always_ff @(posedge clk) key_q <= otp_key;

  always_comb begin
    if (por_n) assume (otp_key == key_q);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

`include "jlb_auth_engine_inst.svh"

  // ==========================================================================
  // Attempts as the tester makes them
  // ==========================================================================

  logic              cmd_take;
  logic              take_relock;
  logic              take_challenge;
  logic              take_response;
  logic              take_ring;
  logic              trng_take;
  logic              relocking;
  logic              challenge_wait_q;
  logic              challenge_ready_q;
  logic [BlockW-1:0] challenge_q;
  logic              attempt_q;
  logic              attempt_fresh_q;
  logic              attempt_cancel_q;
  logic [BlockW-1:0] attempt_challenge_q;
  logic [BlockW-1:0] attempt_response_q;
  logic              fail_due_q;
  logic [       1:0] failures_q;
  logic              locked_out;

  assign cmd_take       = cmd_valid && cmd_ready;
  assign take_relock    = cmd_take && (cmd.kind == CMD_RELOCK);
  assign take_challenge = cmd_take && (cmd.kind == CMD_CHALLENGE);
  assign take_response  = cmd_take && (cmd.kind == CMD_RESPONSE);
  assign take_ring      = cmd_take && (cmd.kind == CMD_RING);
  assign trng_take      = trng_valid && trng_ready;
  assign relocking      = take_relock || tap_reset;

  // A challenge is usable from its TRNG word until the next challenge,
  // response, relock or reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      challenge_wait_q  <= 1'b0;
      challenge_ready_q <= 1'b0;
    end else if (relocking) begin
      challenge_wait_q  <= 1'b0;
      challenge_ready_q <= 1'b0;
    end else if (take_challenge) begin
      challenge_wait_q  <= 1'b1;
      challenge_ready_q <= 1'b0;
    end else begin
      if (trng_take && challenge_wait_q) challenge_wait_q <= 1'b0;
      if (take_response) challenge_ready_q <= 1'b0;
      else if (trng_take && challenge_wait_q) challenge_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trng_take && challenge_wait_q) challenge_q <= trng_data;
  end

  // An attempt runs from an accepted response until its cipher result. A
  // relock or TAP reset in between cancels its unlock. A response taken after
  // the third failure is dropped without one (locked_out below).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_q        <= 1'b0;
      attempt_fresh_q  <= 1'b0;
      attempt_cancel_q <= 1'b0;
    end else if (take_response && !locked_out) begin
      attempt_q        <= 1'b1;
      attempt_fresh_q  <= challenge_ready_q;
      attempt_cancel_q <= relocking;
    end else begin
      if (u_engine.cipher_done_p) attempt_q <= 1'b0;
      if (relocking) attempt_cancel_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_response && !locked_out) begin
      attempt_challenge_q <= challenge_q;
      attempt_response_q  <= cmd.payload;
    end
  end

  // ==========================================================================
  // Cipher results
  // ==========================================================================

  // The ciphertext is the cipher state in its compare cycle. done_p follows
  // one cycle later.
  logic ciphertext_match_q;
  logic result_pass;
  logic result_fail;
  logic pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ciphertext_match_q <= 1'b0;
    else if (u_engine.u_cipher.compare_q)
      ciphertext_match_q <= (u_engine.u_cipher.state_q == attempt_response_q);
  end

  assign result_pass = u_engine.cipher_done_p && attempt_q && ciphertext_match_q &&
                       attempt_fresh_q && !attempt_cancel_q && !relocking;
  assign result_fail = u_engine.cipher_done_p && !(attempt_q && ciphertext_match_q &&
                                                   attempt_fresh_q);

  // A result counts only if the engine is still out of reset one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q     <= 1'b0;
      fail_due_q <= 1'b0;
    end else begin
      pass_q     <= result_pass;
      fail_due_q <= result_fail;
    end
  end

  // Through the TAP a response takes at least 64 tck cycles to shift in, so
  // with TapPaced none reaches the engine in the cycle after a result
  always_comb begin
    if (TapPaced && por_n && fail_due_q) assume (!(cmd_valid && (cmd.kind == CMD_RESPONSE)));
  end

  // ==========================================================================
  // Failure count, kept through every reset but por_n
  // ==========================================================================

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) failures_q <= '0;
    else if (fail_due_q && (failures_q != 2'd3)) failures_q <= failures_q + 1'b1;
  end

  // The third failure counts one cycle after its result, so a response taken
  // in that cycle already comes after it
  assign locked_out = lockout || (fail_due_q && (failures_q == 2'd2));

  // ==========================================================================
  // History
  // ==========================================================================

  logic unlocked_prev_q;
  logic relocking_prev_q;
  logic pass_prev_q;
  logic lockout_prev_q;
  logic ring_ok_q;
  logic req_valid_prev_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      unlocked_prev_q  <= 1'b0;
      relocking_prev_q <= 1'b0;
      pass_prev_q      <= 1'b0;
      lockout_prev_q   <= 1'b0;
      ring_ok_q        <= 1'b0;
      req_valid_prev_q <= 1'b0;
    end else begin
      unlocked_prev_q  <= unlocked;
      relocking_prev_q <= relocking;
      pass_prev_q      <= pass_q && rst_n;
      lockout_prev_q   <= lockout;
      ring_ok_q        <= take_ring && unlocked && !sched_busy && !relocking && rst_n;
      req_valid_prev_q <= host_req_valid;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (por_n) begin
      // unlock only in the cycle after a matching result of a fresh challenge
      a_unlock_after_match : assert (!unlocked || unlocked_prev_q || pass_prev_q);
      a_match_unlocks : assert (!pass_prev_q || !rst_n || unlocked || relocking_prev_q);

      // the cipher runs on the waiting challenge and the device key
      a_cipher_input :
      assert (!u_engine.cipher_start_p || !attempt_fresh_q ||
              ((u_engine.u_cipher.block_in == attempt_challenge_q) &&
               (u_engine.u_cipher.key_in == otp_key)));

      // one step per failed attempt, lockout at three, cleared only by por_n
      a_fail_count : assert (fail_count == failures_q);
      a_lockout : assert (lockout == (failures_q == 2'd3));
      a_lockout_holds : assert (!lockout_prev_q || lockout);
      a_no_unlock_in_lockout : assert (!lockout || !unlocked);
      a_no_run_without_attempt : assert (!u_engine.cipher_start_p || attempt_q);

      // ring requests only while unlocked and no program runs
      a_ring_only_unlocked : assert (!host_req_valid || req_valid_prev_q || ring_ok_q);
    end
  end

  // ==========================================================================
  // Invariants that make the properties inductive
  // ==========================================================================

  logic [FailThermoW-1:0] thermo;
  logic                   cipher_quiet;

  assign thermo = (failures_q == 2'd0) ? 3'b000 : (failures_q == 2'd1) ? 3'b001 :
                  (failures_q == 2'd2) ? 3'b011 : 3'b111;
  assign cipher_quiet = !u_engine.u_cipher.busy_q && !u_engine.u_cipher.compare_q &&
                        !u_engine.u_cipher.done_q;

  always_comb begin
    if (por_n) begin
      h_attempt : assert (attempt_q == (u_engine.attempt_state_q != 2'd0));
      h_quiet : assert ((u_engine.attempt_state_q == 2'd2) || cipher_quiet);
      h_running : assert ((u_engine.attempt_state_q != 2'd2) || !cipher_quiet);
      h_wait : assert (challenge_wait_q == u_engine.fetch_pending_q);
      h_fresh : assert (challenge_ready_q == u_engine.challenge_fresh_q);
      h_challenge : assert (!challenge_ready_q || (challenge_q == u_engine.challenge_q));
      h_key_no_trng : assert ((u_engine.attempt_state_q != 2'd1) || !u_engine.trng_ready_q);
      h_trng_pending : assert (!u_engine.trng_ready_q || u_engine.fetch_pending_q);
      h_ready_or_wait : assert (!(challenge_ready_q && challenge_wait_q));
      h_after_result :
      assert (!(u_engine.attempt_pass_q || u_engine.attempt_fail_q) || cipher_quiet);
      if (lockout) h_lockout_idle : assert (!attempt_q && !pass_q);
      h_thermo : assert (u_engine.fail_q == thermo);
      h_pass : assert (pass_q == u_engine.attempt_pass_q);
      h_fail : assert (fail_due_q == u_engine.attempt_fail_q);
      if (attempt_q) begin
        h_response : assert (attempt_response_q == u_engine.response_q);
        h_attempt_fresh : assert (attempt_fresh_q == u_engine.attempt_fresh_q);
        h_cancel : assert (attempt_cancel_q == u_engine.attempt_cancel_q);
      end
      if ((u_engine.attempt_state_q == 2'd1) && attempt_fresh_q) begin
        h_key_wait : assert (u_engine.challenge_q == attempt_challenge_q);
      end
      if (u_engine.u_cipher.done_q) begin
        h_match : assert (ciphertext_match_q == u_engine.u_cipher.match_q);
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{reply_valid, reply, host_req_last, host_req_data, relock_p};

endmodule
