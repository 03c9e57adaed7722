// ============================================================================
// jlb_ep_session.sv
// Endpoint session control, verdict, counts and status word
// ============================================================================

module jlb_ep_session
  import jlb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // scheduler
    input  logic                           sched_ep_abort,
    output logic                           ep_sched_idle,
    // register file
    input  logic                           regs_sess_start_p,
    input  logic         [       TagW-1:0] regs_sess_start_tag,
    input  sess_kind_e                     regs_sess_start_kind,
    input  logic                           regs_sess_start_group,
    input  logic                           regs_sess_go_p,
    input  logic                           regs_sess_overflow_p,
    output logic                           sess_regs_active,
    output logic                           sess_regs_abort,
    output logic                           sess_regs_end_p,
    output status_word_t                   sess_regs_status,
    output logic         [       TagW-1:0] sess_regs_tag,
    output logic         [   PatternW-1:0] sess_regs_seeds_used,
    output logic         [    WindowW-1:0] sess_regs_goldens_used,
    output logic         [    WindowW-1:0] sess_regs_windows_failed,
    output logic         [   PatternW-1:0] sess_regs_patterns_done,
    output logic                           sess_regs_dp_started,
    output logic                           sess_regs_mem_started,
    // link
    output logic                           ep_link_status_req_p,
    // datapath
    output logic                           ep_seq_start_p,
    output logic                           ep_seq_abort,
    input  logic                           seq_ep_seed_pop_p,
    input  logic                           seq_ep_busy,
    input  logic                           seq_ep_done_p,
    input  logic                           seq_ep_pattern_p,
    input  logic                           cmp_ep_golden_pop_p,
    input  logic                           cmp_ep_compare_p,
    input  logic                           cmp_ep_compare_fail,
    input  logic                           cmp_ep_idle,
    input  logic         [ FailCountW-1:0] cmp_ep_fail_count,
    input  logic                           cmp_ep_fail_overflow,
    // memory engine
    output logic                           ep_mbist_clear_p,
    output logic                           ep_mbist_start_p,
    output logic                           ep_mbist_abort,
    input  logic                           mbist_ep_busy,
    input  logic                           mbist_ep_done_p,
    input  logic         [NumMemories-1:0] mbist_ep_fail_flags,
    input  logic         [ FailCountW-1:0] mbist_ep_fail_count,
    input  logic                           mbist_ep_fail_overflow,
    // repair chain
    output logic                           ep_bisr_clear_p,
    output logic                           ep_bisr_start_p,
    output logic                           ep_bisr_abort,
    input  logic                           bisr_ep_busy,
    input  logic                           bisr_ep_done_p,
    input  logic                           bisr_ep_mismatch,
    // isolation
    output logic                           ep_iso_isolate_req,
    output logic                           ep_iso_restore_req,
    input  logic                           iso_ep_isolated,
    input  logic                           iso_ep_restored,
    input  logic                           iso_ep_error,
    input  logic                           iso_ep_in_function
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // The compare pipeline reports idle one cycle late, so the drain waits it out
  localparam int unsigned DrainMinCycles = 2;
  localparam int unsigned DrainW = 2;
  // Longest hold of a pattern boundary STATUS when its compare is late
  localparam int unsigned HoldCycles = 15;
  localparam int unsigned HoldW = 4;

  // ==========================================================================
  // Abort line and stop conditions
  // ==========================================================================

  sess_state_e state_q;
  sess_state_e state_d;
  logic        abort_q;
  logic        active;
  logic        abort_seen_q;
  logic        error_q;
  logic        fail_q;
  logic        ran_q;
  logic        abort_now;
  logic        error_now;
  logic        stopping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= sched_ep_abort;
    end
  end

  assign active = (state_q != SESS_IDLE) && (state_q != SESS_ENDED);

  // ==========================================================================
  // Session kind and its engine
  // ==========================================================================

  sess_kind_e kind_q;
  logic       group_q;
  logic       kind_logic;
  logic       kind_memory;
  logic       kind_repair;
  logic       engine_done_p;
  logic       engine_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q  <= KIND_LOGIC;
      group_q <= 1'b0;
    end else if (regs_sess_start_p) begin
      kind_q  <= regs_sess_start_kind;
      group_q <= regs_sess_start_group;
    end
  end

  assign kind_logic = (kind_q == KIND_LOGIC);
  assign kind_memory = (kind_q == KIND_MEMORY);
  assign kind_repair = (kind_q == KIND_REPAIR);

  assign engine_done_p = (kind_logic && seq_ep_done_p) || (kind_memory && mbist_ep_done_p) ||
      (kind_repair && bisr_ep_done_p);
  assign engine_busy = seq_ep_busy || mbist_ep_busy || bisr_ep_busy;
  assign abort_now = active && abort_q;
  assign error_now = active && (regs_sess_overflow_p || iso_ep_error);
  assign stopping = abort_seen_q || error_q || abort_now || error_now;

  // ==========================================================================
  // Session state
  // ==========================================================================

  logic [DrainW-1:0] drain_wait_q;
  logic              drain_done;

  // The memory and repair engines are idle once their last compare is over
  always_comb begin
    if (kind_memory) begin
      drain_done = !mbist_ep_busy;
    end else if (kind_repair) begin
      drain_done = !bisr_ep_busy;
    end else begin
      drain_done = (drain_wait_q == '0) && cmp_ep_idle && !seq_ep_busy;
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SESS_IDLE, SESS_ENDED: begin
        if (regs_sess_start_p) begin
          state_d = SESS_ISOLATE;
        end
      end
      SESS_ISOLATE: begin
        if (iso_ep_error) begin
          state_d = SESS_RESTORE;
        end else if (iso_ep_isolated && stopping) begin
          state_d = SESS_RESTORE;
        end else if (iso_ep_isolated) begin
          state_d = group_q ? SESS_WAIT_GO : SESS_RUN;
        end
      end
      SESS_WAIT_GO: begin
        if (stopping) begin
          state_d = SESS_RESTORE;
        end else if (regs_sess_go_p) begin
          state_d = SESS_RUN;
        end
      end
      SESS_RUN: begin
        if (stopping) begin
          state_d = SESS_RESTORE;
        end else if (engine_done_p) begin
          state_d = SESS_DRAIN;
        end
      end
      SESS_DRAIN: begin
        if (stopping || drain_done) begin
          state_d = SESS_RESTORE;
        end
      end
      SESS_RESTORE: begin
        if (iso_ep_restored || iso_ep_error) begin
          state_d = SESS_ENDED;
        end
      end
      default: state_d = SESS_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SESS_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= '0;
    end else if (state_q == SESS_RUN) begin
      drain_wait_q <= DrainW'(DrainMinCycles);
    end else if (drain_wait_q != '0) begin
      drain_wait_q <= drain_wait_q - DrainW'(1);
    end
  end

  // ==========================================================================
  // Session flags and verdict
  // ==========================================================================

  verdict_e            verdict_q;
  logic     [TagW-1:0] tag_q;
  logic                dp_started_q;
  logic                mem_started_q;
  logic                done_seen_q;
  logic                fail_now;
  logic                seq_start;
  logic                session_end;

  assign seq_start   = (state_q != SESS_RUN) && (state_d == SESS_RUN);
  assign session_end = (state_q == SESS_RESTORE) && (state_d == SESS_ENDED);

  always_comb begin
    if (kind_memory) begin
      fail_now = (mbist_ep_fail_flags != '0);
    end else if (kind_repair) begin
      fail_now = bisr_ep_mismatch;
    end else begin
      fail_now = fail_q || (cmp_ep_compare_p && cmp_ep_compare_fail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
      error_q      <= 1'b0;
      fail_q       <= 1'b0;
    end else if (regs_sess_start_p) begin
      abort_seen_q <= 1'b0;
      error_q      <= 1'b0;
      fail_q       <= 1'b0;
    end else if (active) begin
      abort_seen_q <= abort_seen_q || abort_now;
      error_q      <= error_q || error_now;
      fail_q       <= fail_q || (cmp_ep_compare_p && cmp_ep_compare_fail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_q         <= 1'b0;
      dp_started_q  <= 1'b0;
      mem_started_q <= 1'b0;
    end else if (regs_sess_start_p) begin
      ran_q         <= 1'b0;
      dp_started_q  <= 1'b0;
      mem_started_q <= 1'b0;
    end else if (seq_start) begin
      ran_q         <= 1'b1;
      dp_started_q  <= kind_logic;
      mem_started_q <= kind_memory;
    end
  end

  // PASS needs the engine to have reported done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (regs_sess_start_p) begin
      done_seen_q <= 1'b0;
    end else if ((state_q == SESS_RUN) && (state_d == SESS_DRAIN)) begin
      done_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (regs_sess_start_p) begin
      tag_q <= regs_sess_start_tag;
    end
  end

  // An abort seen in the last cycle still wins over the other verdicts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= VERDICT_NONE;
    end else if (regs_sess_start_p) begin
      verdict_q <= VERDICT_NONE;
    end else if (session_end) begin
      if (abort_seen_q || abort_now) begin
        verdict_q <= VERDICT_ABORT;
      end else if (error_q || error_now) begin
        verdict_q <= VERDICT_ERROR;
      end else if (fail_now) begin
        verdict_q <= VERDICT_FAIL;
      end else if (done_seen_q) begin
        verdict_q <= VERDICT_PASS;
      end else begin
        verdict_q <= VERDICT_ERROR;
      end
    end
  end

  // ==========================================================================
  // Datapath and isolation requests
  // ==========================================================================

  logic engine_abort_d;

  assign engine_abort_d = ran_q && stopping &&
      ((state_d == SESS_RUN) || (state_d == SESS_DRAIN) || (state_d == SESS_RESTORE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_seq_start_p     <= 1'b0;
      ep_seq_abort       <= 1'b0;
      ep_iso_isolate_req <= 1'b0;
      ep_iso_restore_req <= 1'b0;
    end else begin
      ep_seq_start_p     <= seq_start && kind_logic;
      ep_seq_abort       <= engine_abort_d && kind_logic;
      ep_iso_isolate_req <= (state_d != SESS_IDLE) && (state_d != SESS_ENDED);
      ep_iso_restore_req <= (state_d == SESS_RESTORE);
    end
  end

  // Both engines are cleared by every accepted START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_mbist_clear_p <= 1'b0;
      ep_mbist_start_p <= 1'b0;
      ep_mbist_abort   <= 1'b0;
      ep_bisr_clear_p  <= 1'b0;
      ep_bisr_start_p  <= 1'b0;
      ep_bisr_abort    <= 1'b0;
    end else begin
      ep_mbist_clear_p <= regs_sess_start_p;
      ep_mbist_start_p <= seq_start && kind_memory;
      ep_mbist_abort   <= engine_abort_d && kind_memory;
      ep_bisr_clear_p  <= regs_sess_start_p;
      ep_bisr_start_p  <= seq_start && kind_repair;
      ep_bisr_abort    <= engine_abort_d && kind_repair;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_sched_idle <= 1'b1;
    end else begin
      ep_sched_idle <= ((state_d == SESS_IDLE) || (state_d == SESS_ENDED)) && !engine_busy;
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  logic [PatternW-1:0] seeds_used_q;
  logic [ WindowW-1:0] goldens_used_q;
  logic [ WindowW-1:0] windows_failed_q;
  logic [PatternW-1:0] patterns_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_used_q     <= '0;
      goldens_used_q   <= '0;
      windows_failed_q <= '0;
      patterns_done_q  <= '0;
    end else if (regs_sess_start_p) begin
      seeds_used_q     <= '0;
      goldens_used_q   <= '0;
      windows_failed_q <= '0;
      patterns_done_q  <= '0;
    end else if (active) begin
      if (seq_ep_seed_pop_p) begin
        seeds_used_q <= seeds_used_q + PatternW'(1);
      end
      if (cmp_ep_golden_pop_p) begin
        goldens_used_q <= goldens_used_q + WindowW'(1);
      end
      if (cmp_ep_compare_p && cmp_ep_compare_fail) begin
        windows_failed_q <= windows_failed_q + WindowW'(1);
      end
      if (seq_ep_pattern_p) begin
        patterns_done_q <= patterns_done_q + PatternW'(1);
      end
    end
  end

  // ==========================================================================
  // Status word and STATUS requests
  // ==========================================================================

  status_word_t             status_d;
  status_word_t             status_q;
  logic                     change_pend_q;
  logic                     hold_q;
  logic         [HoldW-1:0] hold_count_q;
  logic                     hold_set;
  logic                     hold_release;

  always_comb begin
    status_d = '0;
    status_d.tag = tag_q;
    status_d.state = state_q;
    status_d.verdict = verdict_q;
    status_d.in_function = iso_ep_in_function;
    if (kind_memory) begin
      // The fail flags ride in place of the counts, with the verdict they make
      status_d.fail_overflow = mem_started_q && mbist_ep_fail_overflow;
      status_d.fail_count = mem_started_q ? mbist_ep_fail_count : '0;
      status_d.goldens_used_low = mem_started_q ? mbist_ep_fail_flags[7:4] : '0;
      status_d.seeds_used_low = mem_started_q ? mbist_ep_fail_flags[3:0] : '0;
    end else if (kind_logic) begin
      status_d.fail_overflow = dp_started_q && cmp_ep_fail_overflow;
      status_d.fail_count = dp_started_q ? cmp_ep_fail_count : '0;
      status_d.windows_failed_low = windows_failed_q[3:0];
      status_d.goldens_used_low = goldens_used_q[3:0];
      status_d.seeds_used_low = seeds_used_q[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_pend_q <= 1'b0;
    end else if ((status_d != status_q) || ep_link_status_req_p) begin
      change_pend_q <= (status_d != status_q);
    end
  end

  // A pattern boundary holds its STATUS until that boundary's compare is over
  assign hold_set = active && (seq_ep_seed_pop_p || seq_ep_pattern_p);
  assign hold_release = cmp_ep_compare_p || cmp_ep_idle || (hold_count_q == '0) || !active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else if (hold_set) begin
      hold_q       <= 1'b1;
      hold_count_q <= HoldW'(HoldCycles);
    end else if (hold_q) begin
      hold_q       <= !hold_release;
      hold_count_q <= hold_count_q - HoldW'(1);
    end
  end

  assign ep_link_status_req_p = change_pend_q && !hold_q;

  // ==========================================================================
  // Outputs to the register file
  // ==========================================================================

  assign sess_regs_active = active;
  assign sess_regs_abort = abort_q;
  assign sess_regs_end_p = session_end;
  // Reads and STATUS take the live word, so a READ right after a write sees its effect
  assign sess_regs_status = status_d;
  assign sess_regs_tag = tag_q;
  assign sess_regs_seeds_used = seeds_used_q;
  assign sess_regs_goldens_used = goldens_used_q;
  assign sess_regs_windows_failed = windows_failed_q;
  assign sess_regs_patterns_done = patterns_done_q;
  assign sess_regs_dp_started = dp_started_q;
  assign sess_regs_mem_started = mem_started_q;

endmodule
