// ============================================================================
// jlb_seq_formal.sv
// Formal harness for the launch-on-shift sequence
// ============================================================================

module jlb_seq_formal
  import jlb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input session_cfg_t ep_dp_cfg,
    input logic         ep_seq_start_p,
    input logic         ep_seq_abort,
    input logic         ep_dp_seed_valid,
    input logic         ep_cmp_golden_valid,
    input logic         cmp_ep_golden_pop_p
);

  logic                seq_ep_seed_pop_p;
  logic                seq_ep_busy;
  logic                seq_ep_done_p;
  logic                seq_ep_pattern_p;
  logic [PatternW-1:0] seq_ep_patterns_done;
  logic                seq_ep_stall;
  logic                seq_prpg_load_p;
  logic                seq_prpg_step_p;
  logic                seq_mask_hold_p;
  logic                seq_mask_load_p;
  logic                seq_cmp_unload_p;
  logic                seq_cmp_window_end_p;
  logic [PatternW-1:0] seq_cmp_last_pattern;
  logic                dom_scan_en;
  logic                dom_clk_en;

  jlb_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ep_dp_cfg           (ep_dp_cfg),
      .ep_seq_start_p      (ep_seq_start_p),
      .ep_seq_abort        (ep_seq_abort),
      .iso_seq_force_clk   (1'b0),
      .ep_dp_seed_valid    (ep_dp_seed_valid),
      .seq_ep_seed_pop_p   (seq_ep_seed_pop_p),
      .seq_ep_busy         (seq_ep_busy),
      .seq_ep_done_p       (seq_ep_done_p),
      .seq_ep_pattern_p    (seq_ep_pattern_p),
      .seq_ep_patterns_done(seq_ep_patterns_done),
      .seq_ep_stall        (seq_ep_stall),
      .ep_cmp_golden_valid (ep_cmp_golden_valid),
      .cmp_ep_golden_pop_p (cmp_ep_golden_pop_p),
      .cmp_seq_chain_count('0),
      .seq_prpg_load_p     (seq_prpg_load_p),
      .seq_prpg_step_p     (seq_prpg_step_p),
      .seq_mask_hold_p     (seq_mask_hold_p),
      .seq_mask_load_p     (seq_mask_load_p),
      .seq_cmp_unload_p    (seq_cmp_unload_p),
      .seq_cmp_window_end_p(seq_cmp_window_end_p),
      .seq_cmp_last_pattern(seq_cmp_last_pattern),
      .dom_scan_en         (dom_scan_en),
      .dom_clk_en          (dom_clk_en)
  );

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;
  logic in_reset_q = 1'b1;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    in_reset_q <= !rst_n;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Small sessions in LOS
  // ==========================================================================

  // L of 1 to 3, D of 1 or 2, S of 0 to 2, up to three patterns. Seeds,
  // goldens, pops, START and abort are free, so waits fall anywhere the
  // sequencer allows them.
  always_comb begin
    assume (ep_dp_cfg.launch_shift);
    assume (ep_dp_cfg.chain_len_m1 <= ChainLenW'(2));
    assume (ep_dp_cfg.divider_m1 <= DividerW'(1));
    assume (ep_dp_cfg.settle <= SettleW'(2));
    assume (ep_dp_cfg.pattern_count <= PatternW'(3));
    assume (ep_dp_cfg.window_len <= WindowW'(2));
    assume (ep_dp_cfg.reseed_interval inside {ReseedW'(1), ReseedW'(2)});
  end

  // ==========================================================================
  // Domain monitor, as in the sequencer checker
  // ==========================================================================

  // Idle state as encoded in jlb_seq
  localparam logic [2:0] StateIdle = 3'd0;

  logic               start_taken;
  logic               shift_pulse;
  logic               capture_pulse;
  session_cfg_t       session_q;
  logic         [3:0] chain_len;
  logic         [3:0] divider;
  logic         [3:0] settle;
  logic         [5:0] pattern_cycles;

  assign start_taken   = ep_seq_start_p && !ep_seq_abort && (u_seq.state_q == StateIdle);
  assign shift_pulse   = seq_ep_busy && dom_clk_en && dom_scan_en;
  assign capture_pulse = seq_ep_busy && dom_clk_en && !dom_scan_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= '0;
    end else if (start_taken) begin
      session_q <= ep_dp_cfg;
    end
  end

  assign chain_len = 4'(session_q.chain_len_m1) + 4'd1;
  assign divider = 4'(session_q.divider_m1) + 4'd1;
  assign settle = 4'(session_q.settle);
  assign pattern_cycles = 6'((chain_len - 4'd1) * divider) + 6'd2 + 6'(settle);

  // Position in the session
  logic [3:0] shift_pulses_q;
  logic [3:0] captures_q;
  logic [3:0] since_capture_q;
  logic       launch;
  logic       launch_q;
  logic       unload_done;

  assign launch = shift_pulse && (shift_pulses_q == chain_len - 4'd1) &&
                  (captures_q != 4'(session_q.pattern_count));
  assign unload_done = (captures_q == 4'(session_q.pattern_count)) && (shift_pulses_q == chain_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pulses_q  <= '0;
      captures_q      <= '0;
      since_capture_q <= '0;
      launch_q        <= 1'b0;
    end else begin
      launch_q <= launch;
      if (since_capture_q != 4'hF) begin
        since_capture_q <= since_capture_q + 4'd1;
      end
      if (shift_pulse) begin
        shift_pulses_q <= shift_pulses_q + 4'd1;
      end
      if (capture_pulse) begin
        since_capture_q <= '0;
      end
      if (capture_pulse && (shift_pulses_q != '0)) begin
        shift_pulses_q <= '0;
        captures_q     <= captures_q + 4'd1;
      end
      if (start_taken) begin
        shift_pulses_q <= '0;
        captures_q     <= '0;
      end
    end
  end

  // Pattern time, first pulse of one phase to the first of the next
  logic [5:0] phase_cycles_q;
  logic       phase_seen_q;
  logic       capture_seen_q;
  logic       stall_seen_q;
  logic       phase_first;

  assign phase_first = shift_pulse && (!phase_seen_q || capture_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_cycles_q <= '0;
      phase_seen_q   <= 1'b0;
      capture_seen_q <= 1'b0;
      stall_seen_q   <= 1'b0;
    end else begin
      if (phase_cycles_q != 6'h3F) begin
        phase_cycles_q <= phase_cycles_q + 6'd1;
      end
      if (seq_ep_stall) begin
        stall_seen_q <= 1'b1;
      end
      if (capture_pulse) begin
        capture_seen_q <= 1'b1;
      end
      if (phase_first) begin
        phase_cycles_q <= 6'd1;
        phase_seen_q   <= 1'b1;
        capture_seen_q <= 1'b0;
        stall_seen_q   <= 1'b0;
      end
      if (start_taken) begin
        phase_seen_q   <= 1'b0;
        capture_seen_q <= 1'b0;
      end
    end
  end

  // History of the cycle before
  logic launch_checked_q;
  logic abort_q;
  logic stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_checked_q <= 1'b0;
      abort_q          <= 1'b0;
      stall_q          <= 1'b0;
    end else begin
      launch_checked_q <= launch && !ep_seq_abort;
      abort_q          <= ep_seq_abort;
      stall_q          <= seq_ep_stall;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started_q && !in_reset_q) begin
      a_abort_next_cycle :
      assert (!abort_q || (dom_clk_en && !dom_scan_en && !seq_ep_busy && !seq_cmp_unload_p));
    end
    if (started_q && !in_reset_q && !ep_seq_abort) begin
      a_los_capture_after_launch : assert (!launch_checked_q || (capture_pulse && !seq_ep_stall));
      a_los_capture_follows_launch : assert (!capture_pulse || launch_q);
      a_los_scan_en_low_at_capture :
      assert (!seq_ep_busy || dom_scan_en || (dom_clk_en && launch_q) ||
              (!dom_clk_en && unload_done));
      a_los_wait_after_settle :
      assert (!seq_ep_stall || stall_q || (captures_q == '0) || (since_capture_q == settle));
      a_pattern_time :
      assert (!(phase_first && phase_seen_q && !stall_seen_q && !seq_ep_stall) ||
              (phase_cycles_q == pattern_cycles));
    end
  end

endmodule
