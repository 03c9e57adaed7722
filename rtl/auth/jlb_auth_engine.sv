// ============================================================================
// jlb_auth_engine.sv
// Unlock engine, lock state and ring access
// ============================================================================

module jlb_auth_engine
  import jlb_pkg::*;
  import jlb_auth_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,                   // synchronized in both edges
    input  logic                     por_n,
    input  logic                     tap_engine_reset,        // TAP held in reset, synchronized
    // commands from the TAP
    input  logic                     tap_engine_cmd_valid,
    output logic                     tap_engine_cmd_ready,
    input  auth_cmd_t                tap_engine_cmd,
    // replies to the TAP
    output logic                     engine_tap_reply_valid,
    input  logic                     engine_tap_reply_ready,
    output auth_reply_t              engine_tap_reply,
    // TRNG and OTP
    input  logic                     trng_valid,
    output logic                     trng_ready,
    input  logic        [BlockW-1:0] trng_data,
    input  logic                     otp_key_valid,
    input  logic        [  KeyW-1:0] otp_key,
    // external ring channel
    output logic                     auth_host_req_valid,
    output logic                     auth_host_req_last,
    output logic        [ RingW-1:0] auth_host_req_data,
    input  logic                     host_auth_req_ready,
    input  logic                     host_auth_cpl_valid,
    // The opcode echo is not needed, one request is out at a time
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cpl_t                host_auth_cpl,
    // verilator lint_on UNUSEDSIGNAL
    // scheduler and registers
    input  logic                     sched_auth_busy,
    output logic                     auth_sched_relock_p,
    output logic                     auth_regs_unlocked,
    output logic                     auth_regs_lockout,
    output logic        [       1:0] auth_regs_fail_count
);

  typedef enum logic [1:0] {
    ATTEMPT_IDLE = 2'd0,
    ATTEMPT_KEY  = 2'd1,
    ATTEMPT_RUN  = 2'd2
  } attempt_state_e;

  typedef enum logic [1:0] {
    RING_IDLE = 2'd0,
    RING_HEAD = 2'd1,
    RING_DATA = 2'd2,
    RING_WAIT = 2'd3
  } ring_state_e;

  // ==========================================================================
  // Command decode
  // ==========================================================================

  attempt_state_e attempt_state_q;
  attempt_state_e attempt_state_d;
  ring_state_e    ring_state_q;
  ring_state_e    ring_state_d;
  logic           lockout;
  logic           lockout_next;

  logic           cmd_take;
  logic           cmd_relock;
  logic           cmd_challenge;
  logic           cmd_response;
  logic           cmd_ring;
  logic           relock;

  // A second response waits while an attempt runs, which holds the crossing
  // for at most one computation.
  assign tap_engine_cmd_ready = !((tap_engine_cmd.kind == CMD_RESPONSE) &&
                                  (attempt_state_q != ATTEMPT_IDLE));
  assign cmd_take = tap_engine_cmd_valid && tap_engine_cmd_ready;
  assign cmd_relock = cmd_take && (tap_engine_cmd.kind == CMD_RELOCK);
  assign cmd_challenge = cmd_take && (tap_engine_cmd.kind == CMD_CHALLENGE);
  assign cmd_response = cmd_take && (tap_engine_cmd.kind == CMD_RESPONSE);
  assign cmd_ring = cmd_take && (tap_engine_cmd.kind == CMD_RING);

  assign relock = cmd_relock || tap_engine_reset;

  // ==========================================================================
  // Challenge from the TRNG
  // ==========================================================================

  logic               fetch_pending_q;
  logic               trng_ready_q;
  logic               trng_take;
  logic [ BlockW-1:0] challenge_q;
  logic               challenge_fresh_q;
  logic [CmdSeqW-1:0] challenge_seq_q;
  logic               fetch_pending_d;

  assign trng_take = trng_valid && trng_ready_q;

  always_comb begin
    fetch_pending_d = fetch_pending_q;
    if (relock) begin
      fetch_pending_d = 1'b0;
    end else if (cmd_challenge) begin
      fetch_pending_d = 1'b1;
    end else if (trng_take) begin
      fetch_pending_d = 1'b0;
    end
  end

  // The challenge is held still from a response until the cipher has loaded it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= 1'b0;
      trng_ready_q    <= 1'b0;
    end else begin
      fetch_pending_q <= fetch_pending_d;
      trng_ready_q    <= fetch_pending_d && (attempt_state_d != ATTEMPT_KEY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      challenge_q <= '0;
    end else if (trng_take) begin
      challenge_q <= trng_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      challenge_seq_q <= '0;
    end else if (cmd_challenge) begin
      challenge_seq_q <= tap_engine_cmd.seq;
    end
  end

  // One attempt per challenge. A new request or a relock ends it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      challenge_fresh_q <= 1'b0;
    end else if (relock || cmd_challenge || cmd_response) begin
      challenge_fresh_q <= 1'b0;
    end else if (trng_take) begin
      challenge_fresh_q <= 1'b1;
    end
  end

  assign trng_ready = trng_ready_q;

  // ==========================================================================
  // Attempt
  // ==========================================================================

  logic               attempt_start;
  logic               cipher_start_p;
  logic               cipher_done_p;
  logic               cipher_match;
  logic [ BlockW-1:0] response_q;
  logic               attempt_fresh_q;
  logic               attempt_cancel_q;
  logic               attempt_orphan_q;
  logic [CmdSeqW-1:0] attempt_seq_q;
  logic               attempt_pass_q;
  logic               attempt_fail_q;
  logic               attempt_pass_d;
  logic               attempt_fail_d;

  // Responses are dropped without a computation once locked out
  assign attempt_start  = cmd_response && !lockout_next;
  assign cipher_start_p = (attempt_state_q == ATTEMPT_KEY) && otp_key_valid;

  always_comb begin
    attempt_state_d = attempt_state_q;
    unique case (attempt_state_q)
      ATTEMPT_IDLE: if (attempt_start) attempt_state_d = ATTEMPT_KEY;
      ATTEMPT_KEY:  if (otp_key_valid) attempt_state_d = ATTEMPT_RUN;
      ATTEMPT_RUN:  if (cipher_done_p) attempt_state_d = ATTEMPT_IDLE;
      default:      attempt_state_d = ATTEMPT_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_state_q <= ATTEMPT_IDLE;
    end else begin
      attempt_state_q <= attempt_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q      <= '0;
      attempt_fresh_q <= 1'b0;
      attempt_seq_q   <= '0;
    end else if (cmd_response) begin
      response_q      <= tap_engine_cmd.payload;
      attempt_fresh_q <= challenge_fresh_q;
      attempt_seq_q   <= tap_engine_cmd.seq;
    end
  end

  // A relock during a computation keeps its result from unlocking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_cancel_q <= 1'b0;
    end else if (attempt_start) begin
      attempt_cancel_q <= relock;
    end else if (relock) begin
      attempt_cancel_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_orphan_q <= 1'b0;
    end else if (attempt_start) begin
      attempt_orphan_q <= tap_engine_reset;
    end else if (tap_engine_reset) begin
      attempt_orphan_q <= 1'b1;
    end
  end

  jlb_present80 u_cipher (
      .clk      (clk),
      .rst_n    (rst_n),
      .start_p  (cipher_start_p),
      .block_in (challenge_q),
      .key_in   (otp_key),
      .expect_in(response_q),
      .done_p   (cipher_done_p),
      .match    (cipher_match)
  );

  assign attempt_pass_d = cipher_done_p && cipher_match && attempt_fresh_q &&
      !attempt_cancel_q && !relock;
  assign attempt_fail_d = cipher_done_p && !(cipher_match && attempt_fresh_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_pass_q <= 1'b0;
      attempt_fail_q <= 1'b0;
    end else begin
      attempt_pass_q <= attempt_pass_d;
      attempt_fail_q <= attempt_fail_d;
    end
  end

  // ==========================================================================
  // Failure count and lockout
  // ==========================================================================

  // Thermometer code, so a count can only grow by one step. These flops see
  // only por_n. The logic that drives them takes rst_n through a
  // synchronizer, so an update is never cut by an asynchronous reset edge.
  logic [FailThermoW-1:0] fail_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      fail_q <= '0;
    end else if (attempt_fail_q) begin
      fail_q <= {fail_q[FailThermoW-2:0], 1'b1};
    end
  end

  assign lockout = fail_q[FailThermoW-1];

  // The third failure is counted a cycle after its result, so a response
  // taken in that cycle is dropped as well
  assign lockout_next = lockout || (attempt_fail_q && fail_q[FailThermoW-2]);

  // ==========================================================================
  // Unlock state
  // ==========================================================================

  logic unlocked_q;
  logic unlocked_d;
  logic relock_p_q;

  always_comb begin
    unlocked_d = unlocked_q;
    if (relock || attempt_fail_q) begin
      unlocked_d = 1'b0;
    end else if (attempt_pass_q && !attempt_cancel_q) begin
      unlocked_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlocked_q <= 1'b0;
      relock_p_q <= 1'b0;
    end else begin
      unlocked_q <= unlocked_d;
      relock_p_q <= unlocked_q && !unlocked_d;
    end
  end

  assign auth_sched_relock_p  = relock_p_q;
  assign auth_regs_unlocked   = unlocked_q;
  assign auth_regs_lockout    = lockout;
  assign auth_regs_fail_count = {fail_q[1], ^fail_q};

  // ==========================================================================
  // Ring access
  // ==========================================================================

  ring_req_t             ring_cmd;
  logic                  ring_accept;
  logic                  ring_refuse;
  logic                  ring_complete;
  logic                  req_valid_q;
  logic                  req_last_q;
  logic      [RingW-1:0] req_data_q;
  logic      [RingW-1:0] ring_wdata_q;
  logic                  ring_orphan_q;
  chan_cmd_t             ring_head;

  assign ring_cmd = ring_req_t'(tap_engine_cmd.payload[$bits(ring_req_t)-1:0]);

  // Refused with no ring traffic while locked, while a program runs, or
  // while an earlier request is still out
  assign ring_accept = cmd_ring && unlocked_q && !relock && !sched_auth_busy &&
      (ring_state_q == RING_IDLE);
  assign ring_refuse = cmd_ring && !ring_accept;
  assign ring_complete = (ring_state_q == RING_WAIT) && host_auth_cpl_valid;

  always_comb begin
    ring_head      = '0;
    ring_head.dst  = ring_cmd.dst;
    ring_head.op   = ring_cmd.write ? OP_WRITE : OP_READ;
    ring_head.len  = LenW'(1);
    ring_head.addr = ring_cmd.addr;
  end

  always_comb begin
    ring_state_d = ring_state_q;
    unique case (ring_state_q)
      RING_IDLE: if (ring_accept) ring_state_d = RING_HEAD;
      RING_HEAD: begin
        if (host_auth_req_ready) ring_state_d = req_last_q ? RING_WAIT : RING_DATA;
      end
      RING_DATA: if (host_auth_req_ready) ring_state_d = RING_WAIT;
      RING_WAIT: if (host_auth_cpl_valid) ring_state_d = RING_IDLE;
      default:   ring_state_d = RING_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= RING_IDLE;
    end else begin
      ring_state_q <= ring_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= (ring_state_d == RING_HEAD) || (ring_state_d == RING_DATA);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_last_q   <= 1'b0;
      req_data_q   <= '0;
      ring_wdata_q <= '0;
    end else if (ring_accept) begin
      req_last_q   <= !ring_cmd.write;
      req_data_q   <= ring_head;
      ring_wdata_q <= ring_cmd.data;
    end else if ((ring_state_q == RING_HEAD) && host_auth_req_ready && !req_last_q) begin
      req_last_q <= 1'b1;
      req_data_q <= ring_wdata_q;
    end
  end

  // A request left over from before a TAP reset completes without a reply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_orphan_q <= 1'b0;
    end else if (ring_accept) begin
      ring_orphan_q <= 1'b0;
    end else if (tap_engine_reset || cmd_relock) begin
      ring_orphan_q <= 1'b1;
    end
  end

  assign auth_host_req_valid = req_valid_q;
  assign auth_host_req_last  = req_last_q;
  assign auth_host_req_data  = req_data_q;

  // ==========================================================================
  // Replies
  // ==========================================================================

  auth_status_t               status_now;
  auth_status_t               status_sent_q;
  logic                       status_sent_valid_q;
  logic                       status_due;
  logic                       challenge_reply_q;
  logic                       attempt_reply_q;
  logic                       ring_reply_q;
  logic         [CmdSeqW-1:0] ring_seq_q;
  ring_result_t               ring_result_q;
  ring_result_t               ring_result_d;
  logic                       reply_fire;
  auth_reply_t                reply;

  always_comb begin
    status_now = '0;
    status_now.unlocked = unlocked_q;
    status_now.lockout = lockout;
    status_now.fail_count = auth_regs_fail_count;
    status_now.busy = (attempt_state_q != ATTEMPT_IDLE) || attempt_pass_q || attempt_fail_q;
    status_now.challenge_fresh = challenge_fresh_q;
  end

  assign status_due = !status_sent_valid_q || (status_now != status_sent_q);

  // A TAP reset drops pending replies because the TAP has forgotten the
  // sequence numbers they answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      challenge_reply_q <= 1'b0;
    end else if (tap_engine_reset || cmd_challenge) begin
      challenge_reply_q <= 1'b0;
    end else if (trng_take) begin
      challenge_reply_q <= 1'b1;
    end else if (reply_fire && (reply.kind == REPLY_CHALLENGE)) begin
      challenge_reply_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_reply_q <= 1'b0;
    end else if (tap_engine_reset) begin
      attempt_reply_q <= 1'b0;
    end else if (cmd_response && lockout_next) begin
      attempt_reply_q <= 1'b1;
    end else if (cipher_done_p) begin
      attempt_reply_q <= !attempt_orphan_q;
    end else if (reply_fire && (reply.kind == REPLY_ATTEMPT)) begin
      attempt_reply_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_reply_q <= 1'b0;
    end else if (tap_engine_reset) begin
      ring_reply_q <= 1'b0;
    end else if (ring_refuse || (ring_complete && !ring_orphan_q)) begin
      ring_reply_q <= 1'b1;
    end else if (reply_fire && (reply.kind == REPLY_RING)) begin
      ring_reply_q <= 1'b0;
    end
  end

  always_comb begin
    ring_result_d = '0;
    if (ring_refuse) begin
      ring_result_d.refused = 1'b1;
    end else begin
      ring_result_d.link_error = host_auth_cpl.link_error;
      ring_result_d.code       = host_auth_cpl.code;
      ring_result_d.rdata      = host_auth_cpl.rdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_result_q <= '0;
    end else if (ring_refuse || ring_complete) begin
      ring_result_q <= ring_result_d;
    end
  end

  // A request can meet a busy ring only after a relock or TAP reset has
  // orphaned the one in flight, so the reply slot is free for its refusal
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_seq_q <= '0;
    end else if (cmd_ring) begin
      ring_seq_q <= tap_engine_cmd.seq;
    end
  end

  // Attempt, ring, challenge, then status
  always_comb begin
    reply        = '0;
    reply.status = status_now;
    if (attempt_reply_q) begin
      reply.kind = REPLY_ATTEMPT;
      reply.seq  = attempt_seq_q;
    end else if (ring_reply_q) begin
      reply.kind    = REPLY_RING;
      reply.seq     = ring_seq_q;
      reply.payload = BlockW'(ring_result_q);
    end else if (challenge_reply_q) begin
      reply.kind    = REPLY_CHALLENGE;
      reply.seq     = challenge_seq_q;
      reply.payload = challenge_q;
    end else begin
      reply.kind = REPLY_STATUS;
    end
  end

  assign engine_tap_reply_valid = !tap_engine_reset && (attempt_reply_q || ring_reply_q ||
      challenge_reply_q || status_due);
  assign engine_tap_reply = reply;
  assign reply_fire = engine_tap_reply_valid && engine_tap_reply_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_sent_valid_q <= 1'b0;
      status_sent_q       <= '0;
    end else if (tap_engine_reset) begin
      status_sent_valid_q <= 1'b0;
    end else if (reply_fire) begin
      status_sent_valid_q <= 1'b1;
      status_sent_q       <= status_now;
    end
  end

endmodule
