// ============================================================================
// jlb_seq_chk.sv
// Assertions for the shift and capture sequencer
// ============================================================================

module jlb_seq_chk
  import jlb_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input session_cfg_t                   ep_dp_cfg,
    input logic                           ep_seq_start_p,
    input logic                           ep_seq_abort,
    input logic                           iso_seq_force_clk,
    input logic                           ep_dp_seed_valid,
    input logic                           seq_ep_busy,
    input logic                           seq_ep_stall,
    input logic                           seq_prpg_load_p,
    input logic                           seq_prpg_step_p,
    input logic                           seq_ep_seed_pop_p,
    input logic                           seq_mask_hold_p,
    input logic                           seq_mask_load_p,
    input logic                           seq_cmp_unload_p,
    input logic         [            2:0] state_q,
    input logic                           reseed_q,
    input logic                           seed_taken_q,
    input logic                           dom_clk_en,
    input logic                           dom_scan_en,
    input logic                           ep_cmp_golden_valid,
    input logic         [ChainCountW-1:0] cmp_seq_chain_count,
    input logic                           window_end_q,
    input logic         [            1:0] pending_q
);

  // Sequencer states as encoded in jlb_seq
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateLead = 3'd1;
  localparam logic [2:0] StateWait = 3'd2;
  localparam logic [2:0] StateShift = 3'd3;
  localparam logic [2:0] StateCapture = 3'd4;
  localparam logic [2:0] StateTrail = 3'd5;

  logic in_reset_q;
  logic unused_cfg;
  logic start_taken;

  assign unused_cfg  = ^{ep_dp_cfg.window_len, ep_dp_cfg.window_reset};
  assign start_taken = ep_seq_start_p && !ep_seq_abort && (state_q == StateIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Session settings
  // ==========================================================================

  // The sequencer takes its limits at START, so the checks use that copy
  int unsigned chain_len_q;
  int unsigned divider_q;
  int unsigned settle_q;
  int unsigned patterns_q;
  logic        los_q;
  logic        chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_len_q <= 1;
      divider_q   <= 1;
      settle_q    <= 0;
      patterns_q  <= 0;
      los_q       <= 1'b0;
      chain_q     <= 1'b0;
    end else if (start_taken) begin
      chain_len_q <= int'(ep_dp_cfg.chain_len_m1) + 1;
      divider_q   <= int'(ep_dp_cfg.divider_m1) + 1;
      settle_q    <= int'(ep_dp_cfg.settle);
      patterns_q  <= int'(ep_dp_cfg.pattern_count);
      los_q       <= ep_dp_cfg.launch_shift;
      chain_q     <= ep_dp_cfg.chain_capture;
    end
  end

  // ==========================================================================
  // Pattern time monitor
  // ==========================================================================

  int unsigned pattern_cycles;
  int unsigned phase_cycles_q;
  int unsigned loads_q;
  int unsigned loads_expected;
  int unsigned reseed_interval;
  logic        phase_seen_q;
  logic        capture_seen_q;
  logic        stall_seen_q;
  logic        shift_pulse;
  logic        capture_pulse;
  logic        phase_first;
  logic        abort_seen_q;

  assign reseed_interval = (ep_dp_cfg.reseed_interval == '0) ? 256 :
                           int'(ep_dp_cfg.reseed_interval);
  assign pattern_cycles = los_q ? (chain_len_q - 1) * divider_q + 2 + settle_q :
                          chain_len_q * divider_q + 2 + 2 * settle_q;
  assign loads_expected = (int'(ep_dp_cfg.pattern_count) + reseed_interval - 1) / reseed_interval;
  assign shift_pulse = seq_ep_busy && dom_clk_en && dom_scan_en;
  assign capture_pulse = seq_ep_busy && dom_clk_en && !dom_scan_en;
  assign phase_first = shift_pulse && (!phase_seen_q || capture_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_cycles_q <= 0;
      phase_seen_q   <= 1'b0;
      capture_seen_q <= 1'b0;
      stall_seen_q   <= 1'b0;
      loads_q        <= 0;
      abort_seen_q   <= 1'b0;
    end else begin
      phase_cycles_q <= phase_cycles_q + 1;
      if (seq_ep_stall) begin
        stall_seen_q <= 1'b1;
      end
      if (capture_pulse) begin
        capture_seen_q <= 1'b1;
      end
      if (phase_first) begin
        phase_cycles_q <= 1;
        phase_seen_q   <= 1'b1;
        capture_seen_q <= 1'b0;
        stall_seen_q   <= 1'b0;
      end
      if (seq_prpg_load_p) begin
        loads_q <= loads_q + 1;
      end
      if (ep_seq_abort) begin
        abort_seen_q <= 1'b1;
      end
      if (start_taken) begin
        phase_seen_q   <= 1'b0;
        capture_seen_q <= 1'b0;
        loads_q        <= 0;
        abort_seen_q   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_pattern_time :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (phase_first && phase_seen_q && !stall_seen_q && !seq_ep_stall) |->
      (phase_cycles_q == pattern_cycles))
  else
    $error(
        "jlb_seq: pattern took %0d cycles, expected %0d", $sampled(phase_cycles_q), pattern_cycles
    );

  a_no_pulse_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    (seq_ep_stall && !iso_seq_force_clk) |-> !dom_clk_en)
  else $error("jlb_seq: clock enable pulse while waiting");

  a_scan_en_with_clock_low :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (!los_q && (ep_dp_cfg.settle != '0) && !$past(
      ep_seq_abort
  ) && $changed(
      dom_scan_en
  )) |-> !dom_clk_en)
  else $error("jlb_seq: scan enable changed while clock enable high");

  a_outside_test :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    !seq_ep_busy |-> (dom_clk_en && !dom_scan_en))
  else $error("jlb_seq: clock or scan enable wrong outside a test");

  a_load_at_reseed_point :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    seq_prpg_load_p |-> (reseed_q && !seed_taken_q &&
                         (state_q inside {StateLead, StateWait, StateCapture}) &&
                         $past(
      ep_dp_seed_valid
  )))
  else $error("jlb_seq: PRPG load outside a reseed point");

  a_load_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q) ($fell(
      seq_ep_busy
  ) && !abort_seen_q && !ep_seq_abort) |-> (loads_q == loads_expected))
  else
    $error(
        "jlb_seq: %0d seeds loaded in the session, expected %0d", $sampled(loads_q), loads_expected
    );

  a_step_is_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    seq_prpg_step_p |=> (dom_clk_en && dom_scan_en) || ep_seq_abort)
  else $error("jlb_seq: PRPG step without a shift pulse");

  a_no_generator_control_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    ep_seq_abort |-> !(seq_prpg_load_p || seq_prpg_step_p || seq_ep_seed_pop_p ||
                       seq_mask_hold_p || seq_mask_load_p))
  else $error("jlb_seq: generator control in a cycle with the abort high");

  a_unload_is_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    seq_cmp_unload_p |-> (dom_clk_en && dom_scan_en))
  else $error("jlb_seq: unload slot without a shift pulse");

  a_abort_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q)
    ep_seq_abort |=> (dom_clk_en && !dom_scan_en && !seq_ep_busy && !seq_cmp_unload_p))
  else $error("jlb_seq: abort not taken in the next cycle");

  // ==========================================================================
  // Held snapshot
  // ==========================================================================

  // A window-ending phase that starts while an older window still waits for
  // its compare needs that window's golden entry and, with chain capture, a
  // free chain buffer entry. The flops hold the boundary seen in the cycle
  // before the first shift state.
  logic shift_q;
  logic held_q;
  logic held_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q        <= 1'b0;
      held_q         <= 1'b0;
      held_allowed_q <= 1'b0;
    end else begin
      shift_q <= (state_q == StateShift);
      held_q <= window_end_q && (pending_q != '0);
      held_allowed_q <= (pending_q == 2'd1) && ep_cmp_golden_valid &&
          (!chain_q || (cmp_seq_chain_count < ChainCountW'(ChainBufDepth)));
    end
  end

  a_held_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    ((state_q == StateShift) && !shift_q && held_q) |-> held_allowed_q)
  else $error("jlb_seq: window-ending phase started while its snapshot register is held");

  // ==========================================================================
  // LOS sequence
  // ==========================================================================

  // Pulses of the current shift phase and capture phases seen. A capture
  // phase starts at the first pulse with scan enable low after a shift pulse,
  // so the two LOC capture pulses count once.
  int unsigned shift_pulses_q;
  int unsigned captures_q;
  int unsigned since_capture_q;
  logic        launch;
  logic        launch_q;
  logic        unload_done;

  assign launch = los_q && shift_pulse && (shift_pulses_q == chain_len_q - 1) &&
                  (captures_q != patterns_q);
  assign unload_done = (captures_q == patterns_q) && (shift_pulses_q == chain_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pulses_q  <= 0;
      captures_q      <= 0;
      since_capture_q <= 0;
      launch_q        <= 1'b0;
    end else begin
      launch_q        <= launch;
      since_capture_q <= since_capture_q + 1;
      if (shift_pulse) begin
        shift_pulses_q <= shift_pulses_q + 1;
      end
      if (capture_pulse) begin
        since_capture_q <= 0;
      end
      if (capture_pulse && (shift_pulses_q != 0)) begin
        shift_pulses_q <= 0;
        captures_q     <= captures_q + 1;
      end
      if (start_taken) begin
        shift_pulses_q <= 0;
        captures_q     <= 0;
      end
    end
  end

  a_los_capture_after_launch :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (launch && !ep_seq_abort) |=> (capture_pulse && !seq_ep_stall) || ep_seq_abort)
  else $error("jlb_seq: LOS capture pulse not in the cycle after the launch");

  a_los_capture_follows_launch :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (los_q && capture_pulse) |-> launch_q)
  else $error("jlb_seq: LOS capture pulse without a launch in the cycle before");

  a_los_scan_en_low_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (los_q && seq_ep_busy && !dom_scan_en) |-> ((dom_clk_en && launch_q) ||
                                              (!dom_clk_en && unload_done)))
  else $error("jlb_seq: LOS scan enable low outside the capture cycle");

  a_los_wait_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset_q || ep_seq_abort)
    (los_q && seq_ep_stall && !$past(
      seq_ep_stall
  ) && (captures_q != 0)) |-> (since_capture_q == settle_q))
  else $error("jlb_seq: LOS wait not right after the trailing settle");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic        abort_first;
  logic        seed_missing;
  int unsigned window_patterns;
  logic        window_on_last_q;

  assign abort_first = ep_seq_abort && !abort_seen_q;
  assign seed_missing = reseed_q && !seed_taken_q;
  assign window_patterns = (ep_dp_cfg.window_len == '0) ? 65536 : int'(ep_dp_cfg.window_len);

  // Session whose last pattern closes a full window, after at least one earlier window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_on_last_q <= 1'b0;
    end else if (start_taken) begin
      window_on_last_q <= (int'(ep_dp_cfg.pattern_count) > window_patterns) &&
          (int'(ep_dp_cfg.pattern_count) % window_patterns == 0);
    end
  end

  // Divider
  c_divider_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd0));
  c_divider_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd1));
  c_divider_3 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd2));
  c_divider_4 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd3));
  c_divider_5 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd4));
  c_divider_6 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd5));
  c_divider_7 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd6));
  c_divider_8 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.divider_m1 == 3'd7));

  // Settle
  c_settle_0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.settle == 2'd0));
  c_settle_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.settle == 2'd1));
  c_settle_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && (ep_dp_cfg.settle == 2'd2));

  // Waits
  c_late_seed_stall :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ep_stall && seed_missing);
  c_snapshot_stall :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ep_stall && !seed_missing);
  c_chain_stall :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ep_stall && !seed_missing && chain_q &&
                                                      (cmp_seq_chain_count ==
                                                       ChainCountW'(ChainBufDepth)));

  // Window boundary on the last pattern of a completed session
  c_window_on_last :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_ep_busy
  ) && window_on_last_q && !abort_seen_q && !ep_seq_abort);

  // Abort in each busy state
  c_abort_lead :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && (state_q == StateLead));
  c_abort_wait :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && (state_q == StateWait));
  c_abort_shift :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && (state_q == StateShift));
  c_abort_capture :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && (state_q == StateCapture));
  c_abort_trail :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && (state_q == StateTrail));

  // Launch modes by settle and divider
  c_loc_settle_0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && !ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.settle == 2'd0));
  c_loc_settle_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && !ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.settle == 2'd2));
  c_los_settle_0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.settle == 2'd0));
  c_los_settle_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.settle == 2'd2));
  c_loc_divider_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && !ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.divider_m1 == 3'd0));
  c_loc_divider_above_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && !ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.divider_m1 != 3'd0));
  c_los_divider_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.divider_m1 == 3'd0));
  c_los_divider_above_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_taken && ep_dp_cfg.launch_shift &&
                                                      (ep_dp_cfg.divider_m1 != 3'd0));

  // LOS abort between launch and capture
  c_los_abort_launch :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && launch);
  c_los_abort_capture :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first && los_q && capture_pulse);

endmodule

bind jlb_seq jlb_seq_chk u_jlb_seq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ep_dp_cfg          (ep_dp_cfg),
    .ep_seq_start_p     (ep_seq_start_p),
    .ep_seq_abort       (ep_seq_abort),
    .iso_seq_force_clk  (iso_seq_force_clk),
    .ep_dp_seed_valid   (ep_dp_seed_valid),
    .seq_ep_busy        (seq_ep_busy),
    .seq_ep_stall       (seq_ep_stall),
    .seq_prpg_load_p    (seq_prpg_load_p),
    .seq_prpg_step_p    (seq_prpg_step_p),
    .seq_ep_seed_pop_p  (seq_ep_seed_pop_p),
    .seq_mask_hold_p    (seq_mask_hold_p),
    .seq_mask_load_p    (seq_mask_load_p),
    .seq_cmp_unload_p   (seq_cmp_unload_p),
    .state_q            (state_q),
    .reseed_q           (reseed_q),
    .seed_taken_q       (seed_taken_q),
    .dom_clk_en         (dom_clk_en),
    .dom_scan_en        (dom_scan_en),
    .ep_cmp_golden_valid(ep_cmp_golden_valid),
    .cmp_seq_chain_count(cmp_seq_chain_count),
    .window_end_q       (window_end_q),
    .pending_q          (pending_q)
);
