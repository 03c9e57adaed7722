// ============================================================================
// jlb_seq.sv
// Shift and capture sequencer of one domain
// ============================================================================

module jlb_seq
  import jlb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Session control
    input  session_cfg_t                   ep_dp_cfg,
    input  logic                           ep_seq_start_p,
    input  logic                           ep_seq_abort,
    input  logic                           iso_seq_force_clk,
    input  logic                           ep_dp_seed_valid,
    output logic                           seq_ep_seed_pop_p,
    output logic                           seq_ep_busy,
    output logic                           seq_ep_done_p,
    output logic                           seq_ep_pattern_p,
    output logic         [   PatternW-1:0] seq_ep_patterns_done,
    output logic                           seq_ep_stall,
    // Window compare progress
    input  logic                           ep_cmp_golden_valid,
    input  logic                           cmp_ep_golden_pop_p,
    input  logic         [ChainCountW-1:0] cmp_seq_chain_count,
    // Generators, one cycle ahead of the domain
    output logic                           seq_prpg_load_p,
    output logic                           seq_prpg_step_p,
    output logic                           seq_mask_hold_p,
    output logic                           seq_mask_load_p,
    // Unload slots, aligned with dom_clk_en
    output logic                           seq_cmp_unload_p,
    output logic                           seq_cmp_window_end_p,
    output logic         [   PatternW-1:0] seq_cmp_last_pattern,
    // Domain
    output logic                           dom_scan_en,
    output logic                           dom_clk_en
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int unsigned StepW = 3;  // capture steps 0 .. 2S+1
  localparam int unsigned PendingW = 2;

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_LEAD    = 3'd1,
    SEQ_WAIT    = 3'd2,
    SEQ_SHIFT   = 3'd3,
    SEQ_CAPTURE = 3'd4,
    SEQ_TRAIL   = 3'd5
  } seq_state_e;

  // Session settings, taken at START
  typedef struct packed {
    logic [ChainLenW-1:0] chain_len_m1;
    logic [DividerW-1:0]  divider_m1;
    logic [StepW-1:0]     settle_last;
    logic [StepW-1:0]     launch_step;
    logic [StepW-1:0]     capture_step;
    logic [StepW-1:0]     capture_last;
    logic [PatternW-1:0]  pattern_last;
    logic [WindowW-1:0]   window_last;
    logic [ReseedW-1:0]   reseed_last;
    logic                 settle_zero;
    logic                 launch_shift;
    logic                 chain_capture;
  } seq_cfg_t;

  // What the domain does in the next cycle
  typedef struct packed {
    logic clk_en;
    logic scan_en;
    logic step;
    logic unload;
    logic window_end;
    logic load;
    logic mask_load;
    logic pattern;
    logic done;
    logic stall;
    logic busy;
  } seq_issue_t;

  localparam seq_issue_t IssueIdle = '{clk_en: 1'b1, default: 1'b0};

  // ==========================================================================
  // Registers
  // ==========================================================================

  seq_cfg_t cfg_q;
  seq_state_e state_q;
  seq_state_e state_d;
  logic [DividerW-1:0] divider_q;
  logic [DividerW-1:0] divider_d;
  logic [ChainLenW-1:0] pulse_q;
  logic [ChainLenW-1:0] pulse_d;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_d;
  logic [PatternW-1:0] phase_q;
  logic [PatternW-1:0] phase_d;
  logic [PatternW-1:0] last_pattern_q;
  logic [PatternW-1:0] last_pattern_d;
  logic [ReseedW-1:0] reseed_pos_q;
  logic [ReseedW-1:0] reseed_pos_d;
  logic [WindowW-1:0] window_pos_q;
  logic [WindowW-1:0] window_pos_d;
  logic reseed_q;
  logic reseed_d;
  logic final_q;
  logic final_d;
  logic window_end_q;
  logic window_end_d;
  logic unload_q;
  logic unload_d;
  logic seed_taken_q;
  logic seed_taken_d;
  logic [PendingW-1:0] pending_q;
  logic [PendingW-1:0] pending_d;
  seq_issue_t issue_q;
  seq_issue_t issue_d;

  logic start_accept;
  logic seed_ready;
  logic snapshot_ready;
  logic chain_ready;
  logic boundary_ready;
  logic shift_pulse_d;
  logic last_pulse_d;
  logic load_allowed_d;
  logic launch_pulse;
  logic unused_window_reset;

  assign unused_window_reset = ep_dp_cfg.window_reset;
  assign start_accept        = ep_seq_start_p & ~ep_seq_abort & (state_q == SEQ_IDLE);

  // ==========================================================================
  // Session settings
  // ==========================================================================

  // The endpoint holds the configuration stable while a session is active,
  // so the derived limits are computed once here and kept off the
  // sequencing paths. In LOS the capture phase starts with its capture
  // pulse, so the launch and capture steps are both step 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (start_accept) begin
      cfg_q.chain_len_m1 <= ep_dp_cfg.chain_len_m1;
      cfg_q.divider_m1   <= ep_dp_cfg.divider_m1;
      cfg_q.settle_last  <= (ep_dp_cfg.settle == '0) ? '0 : StepW'(ep_dp_cfg.settle) - 1'b1;
      cfg_q.pattern_last <= ep_dp_cfg.pattern_count - 1'b1;
      cfg_q.window_last  <= ep_dp_cfg.window_len - 1'b1;
      cfg_q.reseed_last  <= ep_dp_cfg.reseed_interval - 1'b1;
      cfg_q.settle_zero  <= (ep_dp_cfg.settle == '0);
      cfg_q.launch_shift <= ep_dp_cfg.launch_shift;
      if (ep_dp_cfg.launch_shift) begin
        cfg_q.launch_step  <= '0;
        cfg_q.capture_step <= '0;
        cfg_q.capture_last <= StepW'(ep_dp_cfg.settle);
      end else begin
        cfg_q.launch_step  <= StepW'(ep_dp_cfg.settle);
        cfg_q.capture_step <= StepW'(ep_dp_cfg.settle) + 1'b1;
        cfg_q.capture_last <= {ep_dp_cfg.settle, 1'b1};
      end

      cfg_q.chain_capture <= ep_dp_cfg.chain_capture;
    end
  end

  // ==========================================================================
  // Boundary conditions
  // ==========================================================================

  // A window-ending phase may start while one signature is still on its way
  // to compare, as long as its golden entry is already present. That entry
  // stays until this unit pops it, so the compare ends well before the next
  // snapshot is written. With chain capture the compare also needs a free
  // chain buffer entry, and only that waiting compare can take one.
  assign seed_ready = ~reseed_q | seed_taken_q | issue_q.load;
  assign chain_ready = ~cfg_q.chain_capture | (cmp_seq_chain_count < ChainCountW'(ChainBufDepth));
  assign snapshot_ready = ~window_end_q | (pending_q == '0) |
                          ((pending_q == PendingW'(1)) & ep_cmp_golden_valid & chain_ready);
  assign boundary_ready = seed_ready & snapshot_ready;

  // The LOS launch is the last shift pulse and ends its phase at once,
  // without the D-1 cycles that follow every other pulse
  assign launch_pulse = cfg_q.launch_shift & (pulse_q == cfg_q.chain_len_m1);

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    state_d        = state_q;
    divider_d      = divider_q;
    pulse_d        = pulse_q;
    step_d         = step_q;
    phase_d        = phase_q;
    last_pattern_d = last_pattern_q;
    reseed_pos_d   = reseed_pos_q;
    window_pos_d   = window_pos_q;
    reseed_d       = reseed_q;
    final_d        = final_q;
    window_end_d   = window_end_q;
    unload_d       = unload_q;
    seed_taken_d   = seed_taken_q | issue_q.load;
    issue_d        = '0;

    unique case (state_q)
      // The lead-in before phase 0 lasts at least one cycle, also with settle
      // 0, so the first seed load has a slot that does not count as a stall.
      // The counters are cleared in every idle cycle, not only on START, to
      // keep the START port off the counter paths.
      SEQ_IDLE: begin
        step_d         = '0;
        phase_d        = '0;
        last_pattern_d = '0;
        reseed_pos_d   = '0;
        window_pos_d   = '0;
        reseed_d       = (ep_dp_cfg.pattern_count != '0);
        final_d        = (ep_dp_cfg.pattern_count == '0);
        window_end_d   = 1'b0;
        unload_d       = 1'b0;
        seed_taken_d   = 1'b0;
        if (start_accept) begin
          state_d = SEQ_LEAD;
        end
      end

      SEQ_LEAD: begin
        if (step_q == cfg_q.settle_last) begin
          state_d = boundary_ready ? SEQ_SHIFT : SEQ_WAIT;
        end else begin
          step_d = step_q + 1'b1;
        end
      end

      SEQ_CAPTURE: begin
        if (step_q == cfg_q.capture_last) begin
          state_d = boundary_ready ? SEQ_SHIFT : SEQ_WAIT;
        end else begin
          step_d = step_q + 1'b1;
        end
      end

      SEQ_WAIT: begin
        if (boundary_ready) begin
          state_d = SEQ_SHIFT;
        end
      end

      SEQ_SHIFT: begin
        if ((divider_q != cfg_q.divider_m1) && !launch_pulse) begin
          divider_d = divider_q + 1'b1;
        end else if (pulse_q != cfg_q.chain_len_m1) begin
          divider_d = '0;
          pulse_d   = pulse_q + 1'b1;
        end else if (final_q) begin
          state_d = cfg_q.settle_zero ? SEQ_IDLE : SEQ_TRAIL;
          step_d  = '0;
        end else begin
          // Phase end: move the pattern counters on and work out what the
          // next boundary needs while the capture runs.
          state_d           = SEQ_CAPTURE;
          step_d            = '0;
          phase_d           = phase_q + 1'b1;
          last_pattern_d    = phase_q;
          reseed_pos_d      = (reseed_pos_q == cfg_q.reseed_last) ? '0 : reseed_pos_q + 1'b1;
          window_pos_d      = (window_pos_q == cfg_q.window_last) ? '0 : window_pos_q + 1'b1;
          final_d           = (phase_q == cfg_q.pattern_last);
          reseed_d          = (reseed_pos_q == cfg_q.reseed_last) & ~final_d;
          window_end_d      = (window_pos_q == cfg_q.window_last) | final_d;
          unload_d          = 1'b1;
          seed_taken_d      = 1'b0;
          issue_d.mask_load = (reseed_pos_q == '0);
        end
      end

      SEQ_TRAIL: begin
        if (step_q == cfg_q.settle_last) begin
          state_d = SEQ_IDLE;
        end else begin
          step_d = step_q + 1'b1;
        end
      end

      default: begin
        state_d = SEQ_IDLE;
      end
    endcase

    if (state_d == SEQ_SHIFT && state_q != SEQ_SHIFT) begin
      divider_d = '0;
      pulse_d   = '0;
    end

    // Domain controls for the next cycle
    shift_pulse_d = (state_d == SEQ_SHIFT) & (divider_d == '0);
    last_pulse_d = shift_pulse_d & (pulse_d == cfg_q.chain_len_m1);
    load_allowed_d = (state_d == SEQ_LEAD) | (state_d == SEQ_WAIT) | (state_d == SEQ_CAPTURE);

    issue_d.clk_en = (state_d == SEQ_IDLE) | shift_pulse_d |
                     ((state_d == SEQ_CAPTURE) &
                      ((step_d == cfg_q.launch_step) | (step_d == cfg_q.capture_step)));
    issue_d.scan_en = (state_d == SEQ_LEAD) | (state_d == SEQ_WAIT) | (state_d == SEQ_SHIFT) |
                      ((state_d == SEQ_CAPTURE) & (step_d > cfg_q.capture_step));
    issue_d.step = shift_pulse_d;
    issue_d.unload = shift_pulse_d & unload_d;
    issue_d.window_end = last_pulse_d & unload_d & window_end_d;
    issue_d.load = load_allowed_d & reseed_d & ~seed_taken_d & ep_dp_seed_valid;
    issue_d.pattern = (state_d == SEQ_CAPTURE) & (step_d == cfg_q.capture_last);
    issue_d.done = last_pulse_d & final_d;
    issue_d.stall = (state_d == SEQ_WAIT);
    issue_d.busy = (state_d != SEQ_IDLE);

    // Abort wins over everything
    if (ep_seq_abort) begin
      state_d = SEQ_IDLE;
      issue_d = IssueIdle;
    end
  end

  // Window signatures issued and not yet compared
  always_comb begin
    pending_d = pending_q;
    if (issue_q.window_end) begin
      pending_d = pending_d + 1'b1;
    end
    if (cmp_ep_golden_pop_p) begin
      pending_d = pending_d - 1'b1;
    end
    if (ep_seq_abort || start_accept) begin
      pending_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      divider_q      <= '0;
      pulse_q        <= '0;
      step_q         <= '0;
      phase_q        <= '0;
      last_pattern_q <= '0;
      reseed_pos_q   <= '0;
      window_pos_q   <= '0;
      reseed_q       <= 1'b0;
      final_q        <= 1'b0;
      window_end_q   <= 1'b0;
      unload_q       <= 1'b0;
      seed_taken_q   <= 1'b0;
      pending_q      <= '0;
      issue_q        <= IssueIdle;
    end else begin
      state_q        <= state_d;
      divider_q      <= divider_d;
      pulse_q        <= pulse_d;
      step_q         <= step_d;
      phase_q        <= phase_d;
      last_pattern_q <= last_pattern_d;
      reseed_pos_q   <= reseed_pos_d;
      window_pos_q   <= window_pos_d;
      reseed_q       <= reseed_d;
      final_q        <= final_d;
      window_end_q   <= window_end_d;
      unload_q       <= unload_d;
      seed_taken_q   <= seed_taken_d;
      pending_q      <= pending_d;
      issue_q        <= issue_d;
    end
  end

  // ==========================================================================
  // Generator controls
  // ==========================================================================

  // The issue stage was decided before the abort could be seen, so the
  // abort masks these controls as it masks the domain stage. Otherwise the
  // PRPG and dom_scan_in would move at the edge that ends the session.
  assign seq_prpg_load_p   = issue_q.load & ~ep_seq_abort;
  assign seq_prpg_step_p   = issue_q.step & ~ep_seq_abort;
  assign seq_ep_seed_pop_p = issue_q.load & ~ep_seq_abort;
  assign seq_mask_hold_p   = issue_q.load & ~ep_seq_abort;
  assign seq_mask_load_p   = issue_q.mask_load & ~ep_seq_abort;

  // ==========================================================================
  // Domain stage
  // ==========================================================================

  logic                dom_clk_en_q;
  logic                dom_scan_en_q;
  logic                unload_dom_q;
  logic                window_end_dom_q;
  logic                done_dom_q;
  logic                pattern_dom_q;
  logic                stall_dom_q;
  logic                busy_dom_q;
  logic [PatternW-1:0] last_pattern_dom_q;
  logic [PatternW-1:0] patterns_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_clk_en_q     <= 1'b1;
      dom_scan_en_q    <= 1'b0;
      unload_dom_q     <= 1'b0;
      window_end_dom_q <= 1'b0;
      done_dom_q       <= 1'b0;
      pattern_dom_q    <= 1'b0;
      stall_dom_q      <= 1'b0;
      busy_dom_q       <= 1'b0;
    end else begin
      dom_clk_en_q     <= issue_q.clk_en | iso_seq_force_clk | ep_seq_abort;
      dom_scan_en_q    <= issue_q.scan_en & ~ep_seq_abort;
      unload_dom_q     <= issue_q.unload & ~ep_seq_abort;
      window_end_dom_q <= issue_q.window_end & ~ep_seq_abort;
      done_dom_q       <= issue_q.done & ~ep_seq_abort;
      pattern_dom_q    <= issue_q.pattern & ~ep_seq_abort;
      stall_dom_q      <= issue_q.stall & ~ep_seq_abort;
      busy_dom_q       <= issue_q.busy & ~ep_seq_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pattern_dom_q <= '0;
    end else if (issue_q.window_end && !ep_seq_abort) begin
      last_pattern_dom_q <= last_pattern_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patterns_done_q <= '0;
    end else if (start_accept) begin
      patterns_done_q <= '0;
    end else if (issue_q.pattern && !ep_seq_abort) begin
      patterns_done_q <= patterns_done_q + 1'b1;
    end
  end

  assign dom_clk_en           = dom_clk_en_q;
  assign dom_scan_en          = dom_scan_en_q;
  assign seq_cmp_unload_p     = unload_dom_q;
  assign seq_cmp_window_end_p = window_end_dom_q;
  assign seq_cmp_last_pattern = last_pattern_dom_q;
  assign seq_ep_done_p        = done_dom_q;
  assign seq_ep_pattern_p     = pattern_dom_q;
  assign seq_ep_stall         = stall_dom_q;
  assign seq_ep_busy          = busy_dom_q;
  assign seq_ep_patterns_done = patterns_done_q;

endmodule
