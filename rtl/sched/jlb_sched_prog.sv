// ============================================================================
// jlb_sched_prog.sv
// Program triggers, abort and program status
// ============================================================================

module jlb_sched_prog
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // triggers
    input  logic                                         key_on,
    input  logic                                         key_off,
    input  logic                                         abort_req,
    input  logic                                         regs_prog_sw_start_p,
    input  logic                                         regs_prog_sw_abort_p,
    input  logic         [NumTriggers-1:0]               regs_prog_trigger_enable,
    input  logic         [NumTriggers-1:0][AxiAddrW-1:0] regs_prog_program_base,
    input  logic         [     TimerW-1:0]               regs_prog_timer_period,
    // fetch and admission
    input  logic                                         fetch_prog_ready,
    output logic                                         prog_admit_start_p,
    output logic         [   AxiAddrW-1:0]               prog_admit_base,
    output logic                                         prog_admit_enable,
    output logic                                         prog_admit_flush,
    input  logic                                         admit_prog_last_p,
    input  logic                                         admit_prog_desc_error,
    input  logic                                         admit_prog_idle,
    // contexts
    output logic                                         prog_ctx_abort,
    input  logic         [ NumDomains-1:0]               ctx_prog_idle,
    input  logic         [ NumDomains-1:0]               ctx_prog_repair,
    // endpoints left busy from before the program
    output logic         [ NumDomains-1:0]               prog_ep_abort,
    input  logic         [ NumDomains-1:0]               ep_prog_idle,
    input  logic         [ NumDomains-1:0]               host_prog_idle,
    input  logic                                         auth_prog_relock_p,
    // session reports
    input  logic                                         report_prog_event_p,
    input  verdict_e                                     report_prog_verdict,
    // status
    output sched_state_t                                 prog_regs_state,
    output logic                                         prog_regs_start_refused_p,
    output logic                                         prog_regs_overrun_p,
    output logic                                         prog_regs_end_p,
    output prog_result_e                                 prog_regs_result,
    output logic                                         prog_regs_alarm_p
);

  typedef enum logic [2:0] {
    P_IDLE  = 3'd0,
    P_CLEAN = 3'd1,
    P_RUN   = 3'd2,
    P_DRAIN = 3'd3,
    P_ABORT = 3'd4,
    P_END   = 3'd5
  } prog_state_e;

  prog_state_e                      state_q;
  prog_state_e                      state_d;
  trigger_e                         trigger_q;
  logic                             desc_error_q;
  logic                             not_pass_q;
  logic                             keyon_pending_q;

  // ==========================================================================
  // Trigger edges and timer
  // ==========================================================================

  logic                             key_on_q;
  logic                             key_off_q;
  logic                             key_on_rise;
  logic                             key_off_rise;
  logic        [TimerPrescaleW-1:0] prescale_q;
  logic        [        TimerW-1:0] timer_count_q;
  logic                             timer_enabled;
  logic                             timer_tick;
  logic                             timer_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_on_q  <= 1'b0;
      key_off_q <= 1'b0;
    end else begin
      key_on_q  <= key_on;
      key_off_q <= key_off;
    end
  end

  assign key_on_rise  = key_on && !key_on_q;
  assign key_off_rise = key_off && !key_off_q;

  assign timer_enabled = regs_prog_trigger_enable[TRIG_TIMER] && (regs_prog_timer_period != '0);
  assign timer_tick    = timer_enabled && (prescale_q == '1);
  assign timer_fire    = timer_tick && ((timer_count_q + 1'b1) >= regs_prog_timer_period);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q    <= '0;
      timer_count_q <= '0;
    end else if (!timer_enabled) begin
      prescale_q    <= '0;
      timer_count_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (timer_fire) timer_count_q <= '0;
      else if (timer_tick) timer_count_q <= timer_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Trigger selection
  // ==========================================================================

  logic     idle_start_ok;
  logic     start_any;
  trigger_e start_trigger;
  logic     keyon_abort;
  logic     abort_any;
  logic     program_running;
  logic     pending_start;

  assign program_running = (state_q == P_CLEAN) || (state_q == P_RUN) || (state_q == P_DRAIN);
  assign idle_start_ok = (state_q == P_IDLE) && !abort_req;
  assign pending_start   = (state_q == P_END) && keyon_pending_q && !abort_req &&
                           regs_prog_trigger_enable[TRIG_KEY_ON];

  always_comb begin
    start_any     = 1'b0;
    start_trigger = TRIG_SW;
    if (pending_start) begin
      start_any     = 1'b1;
      start_trigger = TRIG_KEY_ON;
    end else if (idle_start_ok) begin
      if (key_on_rise && regs_prog_trigger_enable[TRIG_KEY_ON]) begin
        start_any     = 1'b1;
        start_trigger = TRIG_KEY_ON;
      end else if (key_off_rise && regs_prog_trigger_enable[TRIG_KEY_OFF]) begin
        start_any     = 1'b1;
        start_trigger = TRIG_KEY_OFF;
      end else if (timer_fire) begin
        start_any     = 1'b1;
        start_trigger = TRIG_TIMER;
      end else if (regs_prog_sw_start_p && regs_prog_trigger_enable[TRIG_SW]) begin
        start_any     = 1'b1;
        start_trigger = TRIG_SW;
      end
    end
  end

  assign keyon_abort = key_on_rise && program_running && (trigger_q == TRIG_KEY_OFF);
  assign abort_any   = program_running && (abort_req || regs_prog_sw_abort_p || keyon_abort);

  // ==========================================================================
  // Program sequence
  // ==========================================================================

  logic [NumDomains-1:0] clean_q;
  logic                  contexts_idle;

  // Repairs are not part of the program, so its end never waits for them
  assign contexts_idle = ((ctx_prog_idle | ctx_prog_repair) == '1) && admit_prog_idle;

  always_comb begin
    state_d = state_q;
    if (abort_any) begin
      state_d = P_ABORT;
    end else begin
      unique case (state_q)
        P_IDLE:  if (start_any) state_d = P_CLEAN;
        P_CLEAN: if ((clean_q == '0) && fetch_prog_ready) state_d = P_RUN;
        P_RUN:   if (admit_prog_last_p || admit_prog_desc_error) state_d = P_DRAIN;
        P_DRAIN: if (contexts_idle) state_d = P_END;
        P_ABORT: if (contexts_idle && (clean_q == '0)) state_d = P_END;
        P_END:   state_d = start_any ? P_CLEAN : P_IDLE;
        default: state_d = P_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= P_IDLE;
      trigger_q       <= TRIG_SW;
      desc_error_q    <= 1'b0;
      not_pass_q      <= 1'b0;
      keyon_pending_q <= 1'b0;
      clean_q         <= '0;
      prog_admit_base <= '0;
    end else begin
      state_q <= state_d;

      if (start_any) begin
        trigger_q       <= start_trigger;
        prog_admit_base <= regs_prog_program_base[start_trigger];
        desc_error_q    <= 1'b0;
        not_pass_q      <= 1'b0;
        keyon_pending_q <= 1'b0;
      end else begin
        if ((state_q == P_RUN) && admit_prog_desc_error) desc_error_q <= 1'b1;
        if (report_prog_event_p && (report_prog_verdict != VERDICT_PASS)) not_pass_q <= 1'b1;
        if (keyon_abort) keyon_pending_q <= 1'b1;
        else if (state_q == P_END) keyon_pending_q <= 1'b0;
      end

      // Endpoints still busy from before the program are aborted first, and so
      // are sessions left behind by the tester when external access relocks.
      // A domain busy with a repair session is left alone.
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (start_any || (auth_prog_relock_p && !program_running)) begin
          clean_q[d] <= (!ep_prog_idle[d] || !host_prog_idle[d]) && !ctx_prog_repair[d];
        end else if (ep_prog_idle[d] && host_prog_idle[d]) clean_q[d] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sessions outside a program
  // ==========================================================================

  // An abort while no program runs holds the abort line of every endpoint
  // busy with a session that the scheduler did not admit, such as one started
  // over JTAG, until it and its channel are idle. Repair sessions are left
  // alone, and nothing is reported.
  logic                  program_idle;
  logic [NumDomains-1:0] idle_abort_q;

  assign program_idle = (state_q == P_IDLE) || (state_q == P_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_abort_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (program_idle && (abort_req || regs_prog_sw_abort_p) && !ep_prog_idle[d] &&
            ctx_prog_idle[d] && !ctx_prog_repair[d])
          idle_abort_q[d] <= 1'b1;
        else if (ep_prog_idle[d] && host_prog_idle[d]) idle_abort_q[d] <= 1'b0;
      end
    end
  end

  assign prog_ep_abort      = clean_q | idle_abort_q;
  assign prog_admit_start_p = (state_q == P_CLEAN) && (state_d == P_RUN);
  assign prog_admit_enable  = (state_q == P_RUN);
  assign prog_admit_flush   = (state_q == P_ABORT) || (state_q == P_DRAIN);
  assign prog_ctx_abort     = (state_q == P_ABORT);

  // ==========================================================================
  // Status and program end
  // ==========================================================================

  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted_q <= 1'b0;
    else if (start_any) aborted_q <= 1'b0;
    else if (abort_any) aborted_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_regs_start_refused_p <= 1'b0;
      prog_regs_overrun_p       <= 1'b0;
      prog_regs_end_p           <= 1'b0;
      prog_regs_result          <= PROG_NONE;
      prog_regs_alarm_p         <= 1'b0;
    end else begin
      prog_regs_start_refused_p <= regs_prog_sw_start_p &&
                                   !(start_any && (start_trigger == TRIG_SW));
      prog_regs_overrun_p <= timer_fire && !(start_any && (start_trigger == TRIG_TIMER));
      prog_regs_end_p <= (state_q == P_END);
      prog_regs_alarm_p <= 1'b0;
      if (state_q == P_END) begin
        if (aborted_q) prog_regs_result <= PROG_ABORTED;
        else if (desc_error_q) prog_regs_result <= PROG_DESC_ERROR;
        else if (not_pass_q) prog_regs_result <= PROG_FAIL;
        else prog_regs_result <= PROG_PASS;
        prog_regs_alarm_p <= aborted_q || desc_error_q || not_pass_q;
      end
    end
  end

  assign prog_regs_state.busy        = (state_q != P_IDLE);
  assign prog_regs_state.aborting    = (state_q == P_ABORT);
  assign prog_regs_state.fetch_ready = fetch_prog_ready;
  assign prog_regs_state.trigger     = trigger_q;

endmodule
