// ============================================================================
// jlb_auth_chk.sv
// Assertions for the unlock engine and ring access
// ============================================================================

module jlb_auth_chk
  import jlb_pkg::*;
  import jlb_auth_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        por_n,
    input logic                        tap_engine_reset,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input auth_cmd_e                   cmd_kind,
    input logic                        cmd_ring,
    input logic                        cipher_start_p,
    input logic                        cipher_done_p,
    input logic                        cipher_match,
    input logic                        cipher_busy,
    input logic                        cipher_compare,
    input logic                        cipher_done,
    input logic      [       KeyW-1:0] cipher_key,
    input logic      [     BlockW-1:0] cipher_state,
    input logic                        attempt_idle,
    input logic                        attempt_fresh,
    input logic                        attempt_pass,
    input logic                        attempt_fail,
    input logic                        unlocked,
    input logic      [FailThermoW-1:0] fail,
    input logic                        ring_accept,
    input logic                        ring_idle,
    input logic                        ring_orphan,
    input logic                        sched_auth_busy,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic                        req_last,
    input logic      [      RingW-1:0] req_data
);

  localparam int unsigned DoneLatency = CipherSteps + 2;

  // ==========================================================================
  // Cipher runs every step
  // ==========================================================================

  int unsigned busy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= 0;
    end else if (cipher_busy) begin
      busy_cycles_q <= busy_cycles_q + 1;
    end else begin
      busy_cycles_q <= 0;
    end
  end

  a_cipher_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cipher_start_p |-> !cipher_busy && !cipher_compare && !cipher_done)
  else $error("jlb_auth: cipher started while running");

  a_cipher_full_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cipher_busy
  ) |-> $past(
      busy_cycles_q
  ) == CipherSteps - 1)
  else $error("jlb_auth: cipher ran %0d steps", $past(busy_cycles_q) + 1);

  a_cipher_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cipher_start_p |-> ##DoneLatency cipher_done_p)
  else $error("jlb_auth: cipher result not at its fixed latency");

  a_cipher_done_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) cipher_done_p |-> $past(
      cipher_start_p, DoneLatency
  ))
  else $error("jlb_auth: cipher result without a start");

  a_key_cleared :
  assert property (@(posedge clk) !cipher_busy |-> cipher_key == '0)
  else $error("jlb_auth: key register not cleared outside a computation");

  a_state_cleared :
  assert property (@(posedge clk) !cipher_busy && !cipher_compare |-> cipher_state == '0)
  else $error("jlb_auth: cipher state left after a computation");

  // ==========================================================================
  // Unlock and lockout
  // ==========================================================================

  a_unlock_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(unlocked) |-> $past(attempt_pass))
  else $error("jlb_auth: unlocked without a passing attempt");

  a_pass_needs_fresh_match :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_pass |-> $past(
      cipher_done_p && cipher_match && attempt_fresh
  ))
  else $error("jlb_auth: pass without a match on a fresh challenge");

  a_no_pass_in_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) fail[FailThermoW-1] |-> !attempt_pass)
  else $error("jlb_auth: attempt passed while locked out");

  a_pass_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(attempt_pass && attempt_fail))
  else $error("jlb_auth: attempt both passed and failed");

  a_fail_legal :
  assert property (@(posedge clk) disable iff (!por_n)
                   fail == 3'b000 || fail == 3'b001 || fail == 3'b011 || fail == 3'b111)
  else $error("jlb_auth: failure count code %b", fail);

  a_fail_steps :
  assert property (@(posedge clk) disable iff (!por_n) $stable(
      fail
  ) || fail == {$past(
      fail[FailThermoW-2:0]
  ), 1'b1})
  else $error("jlb_auth: failure count changed other than by one step");

  a_lockout_sticky :
  assert property (@(posedge clk) disable iff (!por_n) fail[FailThermoW-1] |=> fail[FailThermoW-1])
  else $error("jlb_auth: lockout cleared without por_n");

  // ==========================================================================
  // Ring access
  // ==========================================================================

  a_ring_only_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ring_accept |-> unlocked && !sched_auth_busy && !tap_engine_reset)
  else $error("jlb_auth: ring request taken while locked or busy");

  a_ring_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(req_valid) |-> $past(ring_accept))
  else $error("jlb_auth: ring request without an accepted command");

  a_ring_busy_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ring && !ring_idle |-> ring_orphan)
  else $error("jlb_auth: second ring request while one still needs its reply");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      req_last
  ) && $stable(
      req_data
  ))
  else $error("jlb_auth: ring request beat changed before it was taken");

  // ==========================================================================
  // Crossing use
  // ==========================================================================

  a_cmd_stall_response_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && !cmd_ready |-> cmd_kind == CMD_RESPONSE)
  else $error("jlb_auth: command crossing held for a command other than a response");

  // ==========================================================================
  // Formal properties in simulation
  // ==========================================================================

  a_no_unlock_in_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) fail[FailThermoW-1] |-> !unlocked)
  else $error("jlb_auth: access unlocked while locked out");

  // A response taken after the third failure must not start the cipher
  a_no_run_in_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) cipher_start_p |-> !fail[FailThermoW-1])
  else $error("jlb_auth: cipher started while locked out");

  // Also covers a response taken in the cycle in which the third failure counts
  a_idle_in_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) fail[FailThermoW-1] |-> attempt_idle)
  else $error("jlb_auth: attempt under way while locked out");

  // A ring request has a length that the endpoint serves, and its last flag
  // falls on the beat that the length predicts, as the host frames it
  logic            req_fire;
  logic            req_open_q;
  logic [LenW-1:0] req_left_q;
  chan_cmd_t       req_cmd;

  assign req_fire = req_valid && req_ready;
  assign req_cmd  = chan_cmd_t'(req_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open_q <= 1'b0;
      req_left_q <= '0;
    end else if (req_fire && !req_open_q) begin
      req_open_q <= (req_cmd.op == OP_WRITE) && (req_cmd.len != '0);
      req_left_q <= (req_cmd.op == OP_WRITE) ? req_cmd.len : '0;
    end else if (req_fire) begin
      req_open_q <= (req_left_q != LenW'(1));
      req_left_q <= req_left_q - 1'b1;
    end
  end

  a_ring_req_served :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire && !req_open_q |->
      (req_cmd.op == OP_WRITE && req_cmd.len != '0 && req_cmd.len <= LenW'(MaxPayload) &&
       !req_last) ||
      (req_cmd.op == OP_READ && req_cmd.len != '0 && req_cmd.len <= LenW'(MaxReadLen) &&
       req_last))
  else $error("jlb_auth: ring request with a length the endpoint does not serve");

  a_ring_req_last :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire && req_open_q |->
      req_last == (req_left_q == LenW'(1)))
  else $error("jlb_auth: ring request last flag does not match its length");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_unlock :
  cover property (@(posedge clk) disable iff (!rst_n) attempt_pass);
  c_wrong_response :
  cover property (@(posedge clk) disable iff (!rst_n) attempt_fail);
  c_lockout :
  cover property (@(posedge clk) disable iff (!rst_n) attempt_fail && (fail == 3'b011));
  // Dropped without a computation
  c_attempt_in_lockout :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && (cmd_kind == CMD_RESPONSE) && fail[FailThermoW-1]);
  c_attempt_in_session :
  cover property (@(posedge clk) disable iff (!rst_n) cipher_start_p && sched_auth_busy);
  c_ring_access :
  cover property (@(posedge clk) disable iff (!rst_n) ring_accept);

endmodule

bind jlb_auth_engine jlb_auth_chk u_auth_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .por_n           (por_n),
    .tap_engine_reset(tap_engine_reset),
    .cmd_valid       (tap_engine_cmd_valid),
    .cmd_ready       (tap_engine_cmd_ready),
    .cmd_kind        (tap_engine_cmd.kind),
    .cmd_ring        (cmd_ring),
    .cipher_start_p  (cipher_start_p),
    .cipher_done_p   (cipher_done_p),
    .cipher_match    (cipher_match),
    .cipher_busy     (u_cipher.busy_q),
    .cipher_compare  (u_cipher.compare_q),
    .cipher_done     (u_cipher.done_q),
    .cipher_key      (u_cipher.key_q),
    .cipher_state    (u_cipher.state_q),
    .attempt_idle    (attempt_state_q == ATTEMPT_IDLE),
    .attempt_fresh   (attempt_fresh_q),
    .attempt_pass    (attempt_pass_q),
    .attempt_fail    (attempt_fail_q),
    .unlocked        (unlocked_q),
    .fail            (fail_q),
    .ring_accept     (ring_accept),
    .ring_idle       (ring_state_q == RING_IDLE),
    .ring_orphan     (ring_orphan_q),
    .sched_auth_busy (sched_auth_busy),
    .req_valid       (auth_host_req_valid),
    .req_ready       (host_auth_req_ready),
    .req_last        (auth_host_req_last),
    .req_data        (auth_host_req_data)
);
