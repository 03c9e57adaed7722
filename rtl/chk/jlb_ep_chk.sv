// ============================================================================
// jlb_ep_chk.sv
// Assertions for endpoint session control and status
// ============================================================================

module jlb_ep_chk
  import jlb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input sess_state_e            state_q,
    input verdict_e               verdict_q,
    input logic                   regs_sess_start_p,
    input logic        [TagW-1:0] regs_sess_start_tag,
    input logic        [TagW-1:0] status_tag,
    input sess_state_e            status_state,
    input verdict_e               status_verdict,
    input logic                   ep_seq_start_p,
    input logic                   ep_seq_abort,
    input logic                   ep_iso_restore_req,
    input logic                   ep_iso_isolate_req,
    input logic                   ep_sched_idle,
    input logic                   abort_q,
    input sess_kind_e             kind_q,
    input logic                   ep_mbist_start_p,
    input logic                   ep_mbist_abort,
    input logic                   ep_bisr_start_p,
    input logic                   ep_bisr_abort,
    input logic                   group_q,
    input logic                   regs_sess_start_group,
    input logic                   regs_sess_go_p,
    input logic                   stopping
);

  // ==========================================================================
  // Shadow of the last START tag
  // ==========================================================================

  logic [TagW-1:0] start_tag_q;
  logic            active;

  assign active = (state_q != SESS_IDLE) && (state_q != SESS_ENDED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_tag_q <= '0;
    end else if (regs_sess_start_p) begin
      start_tag_q <= regs_sess_start_tag;
    end
  end

  // ==========================================================================
  // START
  // ==========================================================================

  a_start_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sess_start_p |-> !active)
  else $error("START accepted while a session is active");

  a_start_not_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sess_start_p |-> !abort_q)
  else $error("START accepted while the abort line is high");

  a_start_clears_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sess_start_p |=> (verdict_q == VERDICT_NONE) && (state_q == SESS_ISOLATE))
  else $error("START did not clear the verdict");

  // ==========================================================================
  // Verdict and tag
  // ==========================================================================

  a_verdict_none_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (verdict_q != VERDICT_NONE) |-> (state_q == SESS_ENDED))
  else $error("verdict set before ENDED");

  a_verdict_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) |-> (verdict_q != VERDICT_NONE))
  else $error("ENDED without a verdict");

  a_status_tag :
  assert property (@(posedge clk) disable iff (!rst_n) status_tag == start_tag_q)
  else $error("status tag differs from the last START tag");

  a_status_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (status_state == state_q) && (status_verdict == verdict_q))
  else $error("status word does not show the session");

  // ==========================================================================
  // Datapath and isolation requests
  // ==========================================================================

  a_seq_start_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ep_seq_start_p |-> ep_iso_isolate_req && (state_q == SESS_RUN))
  else $error("sequencer started outside an isolated run");

  a_restore_within_isolate :
  assert property (@(posedge clk) disable iff (!rst_n) ep_iso_restore_req |-> ep_iso_isolate_req)
  else $error("restore requested without isolation");

  a_abort_stops_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_q && (state_q == SESS_RUN)) |=> (state_q == SESS_RESTORE))
  else $error("abort did not leave the run");

  a_abort_seq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_q && (state_q == SESS_RUN) && (kind_q == KIND_LOGIC)) |=> ep_seq_abort)
  else $error("sequencer not stopped on abort");

  a_abort_mbist_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_q && (state_q == SESS_RUN) && (kind_q == KIND_MEMORY)) |=> ep_mbist_abort)
  else $error("memory engine not stopped on abort");

  a_abort_bisr_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort_q && (state_q == SESS_RUN) && (kind_q == KIND_REPAIR)) |=> ep_bisr_abort)
  else $error("repair chain not stopped on abort");

  // Only the engine of the session kind is started, and only in an isolated run
  a_engine_start_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ep_seq_start_p -> (kind_q == KIND_LOGIC)) && (ep_mbist_start_p -> (kind_q == KIND_MEMORY))
      && (ep_bisr_start_p -> (kind_q == KIND_REPAIR)))
  else $error("engine started for another session kind");

  a_engine_start_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ep_mbist_start_p || ep_bisr_start_p) |-> ep_iso_isolate_req && (state_q == SESS_RUN))
  else $error("engine started outside an isolated run");

  a_seq_quiet_other_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kind_q != KIND_LOGIC) |-> !ep_seq_start_p && !ep_seq_abort)
  else $error("sequencer driven in a memory or repair session");

  a_idle_only_when_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) ep_sched_idle |-> !active)
  else $error("idle reported during a session");

  // ==========================================================================
  // Group sessions
  // ==========================================================================

  logic engine_start;
  logic go_taken_q;

  assign engine_start = ep_seq_start_p || ep_mbist_start_p || ep_bisr_start_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_taken_q <= 1'b0;
    end else begin
      go_taken_q <= regs_sess_go_p && (state_q == SESS_WAIT_GO) && !stopping;
    end
  end

  a_group_flag_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sess_start_p |=> group_q == $past(
      regs_sess_start_group
  ))
  else $error("group flag of the session differs from the START that made it");

  a_group_waits_for_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ISOLATE) && group_q |=> (state_q != SESS_RUN))
  else $error("group session left ISOLATE for RUN without GO");

  a_group_engine_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) engine_start && group_q |-> go_taken_q)
  else $error("engine started in a group session before GO");

  a_single_no_wait_go :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == SESS_WAIT_GO) |-> group_q)
  else $error("session of one domain waits for GO");

  a_wait_go_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_WAIT_GO) |-> ep_iso_isolate_req && !ep_iso_restore_req && !engine_start)
  else $error("WAIT_GO without the domain held isolated and the engines idle");

  a_go_enters_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_WAIT_GO) && regs_sess_go_p && !stopping |=> (state_q == SESS_RUN))
  else $error("GO in WAIT_GO did not start the run");

  a_wait_go_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_WAIT_GO) && stopping |=> (state_q == SESS_RESTORE))
  else $error("stop condition in WAIT_GO did not enter RESTORE");

  a_go_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sess_go_p && (state_q inside {SESS_IDLE, SESS_DRAIN, SESS_RESTORE, SESS_ENDED}) |=>
      (state_q != SESS_RUN))
  else $error("GO outside WAIT_GO changed the session");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_group_start :
  cover property (@(posedge clk) disable iff (!rst_n) regs_sess_start_p && regs_sess_start_group);
  c_go_in_wait_go :
  cover property (@(posedge clk) disable iff (!rst_n) regs_sess_go_p && (state_q == SESS_WAIT_GO));
  c_go_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) regs_sess_go_p && (state_q != SESS_WAIT_GO));
  c_abort_in_wait_go :
  cover property (@(posedge clk) disable iff (!rst_n) abort_q && (state_q == SESS_WAIT_GO));

  logic abort_prev_q;
  logic abort_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_prev_q <= 1'b0;
    end else begin
      abort_prev_q <= abort_q;
    end
  end

  assign abort_rise = abort_q && !abort_prev_q;

  // Abort in each active session state
  c_abort_in_isolate :
  cover property (@(posedge clk) disable iff (!rst_n) abort_rise && (state_q == SESS_ISOLATE));
  c_abort_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) abort_q && (state_q == SESS_RUN));
  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) abort_rise && (state_q == SESS_DRAIN));
  c_abort_in_restore :
  cover property (@(posedge clk) disable iff (!rst_n) abort_rise && (state_q == SESS_RESTORE));

  // Kinds and their verdicts
  c_memory_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (kind_q == KIND_MEMORY) && (verdict_q == VERDICT_PASS));
  c_memory_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (kind_q == KIND_MEMORY) && (verdict_q == VERDICT_FAIL));
  c_memory_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (kind_q == KIND_MEMORY) && (verdict_q == VERDICT_ABORT));
  c_repair_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (kind_q == KIND_REPAIR) && (verdict_q == VERDICT_PASS));
  c_repair_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (kind_q == KIND_REPAIR) && (verdict_q == VERDICT_FAIL));

  // Verdicts
  c_verdict_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (verdict_q == VERDICT_PASS));
  c_verdict_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (verdict_q == VERDICT_FAIL));
  c_verdict_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (verdict_q == VERDICT_ABORT));
  c_verdict_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == SESS_ENDED) && (verdict_q == VERDICT_ERROR));

endmodule

bind jlb_ep_session jlb_ep_chk u_jlb_ep_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .state_q              (state_q),
    .verdict_q            (verdict_q),
    .regs_sess_start_p    (regs_sess_start_p),
    .regs_sess_start_tag  (regs_sess_start_tag),
    .status_tag           (status_d.tag),
    .status_state         (status_d.state),
    .status_verdict       (status_d.verdict),
    .ep_seq_start_p       (ep_seq_start_p),
    .ep_seq_abort         (ep_seq_abort),
    .ep_iso_restore_req   (ep_iso_restore_req),
    .ep_iso_isolate_req   (ep_iso_isolate_req),
    .ep_sched_idle        (ep_sched_idle),
    .abort_q              (abort_q),
    .kind_q               (kind_q),
    .ep_mbist_start_p     (ep_mbist_start_p),
    .ep_mbist_abort       (ep_mbist_abort),
    .ep_bisr_start_p      (ep_bisr_start_p),
    .ep_bisr_abort        (ep_bisr_abort),
    .group_q              (group_q),
    .regs_sess_start_group(regs_sess_start_group),
    .regs_sess_go_p       (regs_sess_go_p),
    .stopping             (stopping)
);
