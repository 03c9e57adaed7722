// ============================================================================
// jlb_chain_pairing_formal.sv
// Formal harness for chain capture across sequencer and compare
// ============================================================================

module jlb_chain_pairing_formal
  import jlb_pkg::*;
#(
    parameter int unsigned Watched = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input session_cfg_t                  ep_dp_cfg,
    input logic                          ep_seq_start_p,
    input logic                          ep_seq_abort,
    input logic                          ep_dp_seed_valid,
    input logic                          ep_cmp_golden_valid,
    input logic         [     MisrW-1:0] ep_cmp_golden,
    input logic                          ep_cmp_fail_remove_p,
    input logic         [FailIndexW-1:0] ep_cmp_fail_remove_index,
    input logic         [   Watched-1:0] mask_watched,
    input logic         [   Watched-1:0] scan_out_watched
);

  // ==========================================================================
  // Watched chains
  // ==========================================================================

  // Only the first chains carry data and every other chain is masked, so
  // the rest of the 512-bit datapath folds to constants and the bound can
  // go deeper. The pairing does not depend on the data.
  logic [NumChains-1:0] mask_cmp_mask;
  logic [NumChains-1:0] dom_scan_out;

  assign mask_cmp_mask = {{(NumChains - Watched) {1'b1}}, mask_watched};
  assign dom_scan_out  = {{(NumChains - Watched) {1'b0}}, scan_out_watched};

  // ==========================================================================
  // Sequencer and compare unit
  // ==========================================================================

  logic                          seq_ep_seed_pop_p;
  logic                          seq_ep_busy;
  logic                          seq_ep_done_p;
  logic                          seq_ep_pattern_p;
  logic        [   PatternW-1:0] seq_ep_patterns_done;
  logic                          seq_ep_stall;
  logic                          seq_prpg_load_p;
  logic                          seq_prpg_step_p;
  logic                          seq_mask_hold_p;
  logic                          seq_mask_load_p;
  logic                          seq_cmp_unload_p;
  logic                          seq_cmp_window_end_p;
  logic        [   PatternW-1:0] seq_cmp_last_pattern;
  logic                          dom_scan_en;
  logic                          dom_clk_en;
  logic                          cmp_ep_golden_pop_p;
  logic                          cmp_ep_compare_p;
  logic                          cmp_ep_compare_fail;
  logic                          cmp_ep_idle;
  logic        [    WindowW-1:0] cmp_ep_windows_done;
  logic        [    WindowW-1:0] cmp_ep_windows_failed;
  logic        [      MisrW-1:0] cmp_ep_snapshot;
  logic                          cmp_ep_fail_valid;
  fail_entry_t                   cmp_ep_fail_head;
  logic        [ FailIndexW-1:0] cmp_ep_fail_head_index;
  logic        [ FailCountW-1:0] cmp_ep_fail_count;
  logic                          cmp_ep_fail_overflow;
  logic                          cmp_ep_fail_head_chain;
  logic        [  NumChains-1:0] cmp_ep_chain_head;
  logic        [ChainCountW-1:0] cmp_ep_chain_count;
  logic        [ChainCountW-1:0] cmp_seq_chain_count;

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
      .cmp_seq_chain_count (cmp_seq_chain_count),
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

  jlb_cmp u_cmp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ep_cmp_window_reset     (ep_dp_cfg.window_reset),
      .ep_cmp_chain_capture    (ep_dp_cfg.chain_capture),
      .ep_seq_start_p          (ep_seq_start_p),
      .ep_seq_abort            (ep_seq_abort),
      .seq_cmp_unload_p        (seq_cmp_unload_p),
      .seq_cmp_window_end_p    (seq_cmp_window_end_p),
      .seq_cmp_last_pattern    (seq_cmp_last_pattern),
      .mask_cmp_mask           (mask_cmp_mask),
      .dom_scan_out            (dom_scan_out),
      .ep_cmp_golden_valid     (ep_cmp_golden_valid),
      .ep_cmp_golden           (ep_cmp_golden),
      .cmp_ep_golden_pop_p     (cmp_ep_golden_pop_p),
      .cmp_ep_compare_p        (cmp_ep_compare_p),
      .cmp_ep_compare_fail     (cmp_ep_compare_fail),
      .cmp_ep_idle             (cmp_ep_idle),
      .cmp_ep_windows_done     (cmp_ep_windows_done),
      .cmp_ep_windows_failed   (cmp_ep_windows_failed),
      .cmp_ep_snapshot         (cmp_ep_snapshot),
      .cmp_ep_fail_valid       (cmp_ep_fail_valid),
      .cmp_ep_fail_head        (cmp_ep_fail_head),
      .cmp_ep_fail_head_index  (cmp_ep_fail_head_index),
      .cmp_ep_fail_count       (cmp_ep_fail_count),
      .cmp_ep_fail_overflow    (cmp_ep_fail_overflow),
      .ep_cmp_fail_remove_p    (ep_cmp_fail_remove_p),
      .ep_cmp_fail_remove_index(ep_cmp_fail_remove_index),
      .cmp_ep_fail_head_chain  (cmp_ep_fail_head_chain),
      .cmp_ep_chain_head       (cmp_ep_chain_head),
      .cmp_ep_chain_count      (cmp_ep_chain_count),
      .cmp_seq_chain_count     (cmp_seq_chain_count)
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
  // Endpoint behaviour
  // ==========================================================================

  // Sequencer state as encoded in jlb_seq
  localparam logic [2:0] StateIdle = 3'd0;

  session_cfg_t             cfg_q;
  logic                     cfg_locked_q;
  logic         [MisrW-1:0] golden_q;
  logic                     golden_kept_q;
  logic                     quiet;
  logic         [      1:0] quiet_cycles_q;
  logic                     start_allowed;

  // START only after both units have been idle for a few cycles, because
  // the endpoint waits for the drain and the domain's reset in between
  assign quiet = (u_seq.state_q == StateIdle) && !seq_ep_busy && cmp_ep_idle && !seq_cmp_unload_p;
  assign start_allowed = quiet && (quiet_cycles_q == 2'd3) && !ep_seq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q          <= '0;
      cfg_locked_q   <= 1'b0;
      golden_q       <= '0;
      golden_kept_q  <= 1'b0;
      quiet_cycles_q <= '0;
    end else begin
      cfg_q          <= ep_dp_cfg;
      cfg_locked_q   <= ep_seq_start_p || !quiet;
      golden_q       <= ep_cmp_golden;
      golden_kept_q  <= ep_cmp_golden_valid && !cmp_ep_golden_pop_p && !ep_seq_abort;
      quiet_cycles_q <= !quiet ? 2'd0 : (quiet_cycles_q == 2'd3) ? 2'd3 : quiet_cycles_q + 2'd1;
    end
  end

  // L of 1 to 3, D of 1 or 2, S of 0 to 2, up to four patterns, windows of
  // one or two patterns, both launch and window modes. The configuration
  // holds from START until both units are idle again. A golden entry stays
  // unchanged until it is popped or the session is aborted, and everything
  // else (seeds, goldens, removes, START and abort) is free.
  always_comb begin
    assume (ep_dp_cfg.chain_len_m1 <= ChainLenW'(2));
    assume (ep_dp_cfg.divider_m1 <= DividerW'(1));
    assume (ep_dp_cfg.settle <= SettleW'(2));
    assume (ep_dp_cfg.pattern_count <= PatternW'(4));
    assume (ep_dp_cfg.window_len inside {WindowW'(1), WindowW'(2)});
    assume (ep_dp_cfg.reseed_interval inside {ReseedW'(1), ReseedW'(2)});
    assume (!ep_seq_start_p || start_allowed);
    if (started_q && cfg_locked_q) begin
      assume (ep_dp_cfg == cfg_q);
    end
    if (started_q && golden_kept_q) begin
      assume (ep_cmp_golden_valid && (ep_cmp_golden == golden_q));
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Session mode, taken at START
  logic chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= 1'b0;
    end else if (ep_seq_start_p) begin
      chain_q <= ep_dp_cfg.chain_capture;
    end
  end

  // Parity of the watched chains over each window, from the unit's inputs
  logic               model_valid_q;
  logic               model_end_q;
  logic [Watched-1:0] model_sample_q;
  logic [Watched-1:0] model_parity_q;
  logic [Watched-1:0] model_window_q;
  logic [Watched-1:0] model_observed;

  assign model_observed = model_sample_q & ~mask_cmp_mask[Watched-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q  <= 1'b0;
      model_end_q    <= 1'b0;
      model_sample_q <= '0;
      model_parity_q <= '0;
      model_window_q <= '0;
    end else begin
      model_valid_q <= seq_cmp_unload_p && !ep_seq_abort;
      model_end_q   <= seq_cmp_window_end_p;
      if (seq_cmp_unload_p) begin
        model_sample_q <= dom_scan_out[Watched-1:0];
      end
      if (ep_seq_start_p) begin
        model_parity_q <= '0;
      end else if (model_valid_q && !ep_seq_abort) begin
        if (model_end_q) begin
          model_window_q <= model_parity_q ^ model_observed;
          model_parity_q <= '0;
        end else begin
          model_parity_q <= model_parity_q ^ model_observed;
        end
      end
    end
  end

  // Expected chain buffer: the window parity of every failing compare of a
  // chain session, in order, removed with its fail entry
  logic               fail_push;
  logic               fail_pop;
  logic [Watched-1:0] model_first_q;
  logic [Watched-1:0] model_second_q;
  logic [        1:0] model_count_q;

  assign fail_push = u_cmp.u_fail_fifo.push;
  assign fail_pop  = u_cmp.u_fail_fifo.pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_first_q  <= '0;
      model_second_q <= '0;
      model_count_q  <= '0;
    end else if (ep_seq_start_p) begin
      model_count_q <= '0;
    end else if (chain_q) begin
      if (fail_pop && fail_push) begin
        if (model_count_q == 2'd1) begin
          model_first_q <= model_window_q;
        end else begin
          model_first_q  <= model_second_q;
          model_second_q <= model_window_q;
        end
      end else if (fail_pop) begin
        model_first_q <= model_second_q;
        model_count_q <= model_count_q - 2'd1;
      end else if (fail_push) begin
        if (model_count_q == 2'd0) begin
          model_first_q <= model_window_q;
        end else begin
          model_second_q <= model_window_q;
        end
        model_count_q <= model_count_q + 2'd1;
      end
    end
  end

  // Windows passed to the compare unit and not yet popped
  logic       window_end;
  logic [2:0] outstanding_q;
  logic       older_due_q;

  assign window_end = seq_cmp_unload_p && seq_cmp_window_end_p && !ep_seq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      older_due_q   <= 1'b0;
    end else if (ep_seq_abort || ep_seq_start_p) begin
      outstanding_q <= '0;
      older_due_q   <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + 3'(window_end) - 3'(cmp_ep_golden_pop_p);
      older_due_q   <= window_end && (outstanding_q == 3'd1) && !cmp_ep_golden_pop_p;
    end
  end

  // History of the cycle before
  logic start_q;
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= ep_seq_start_p;
      abort_q <= ep_seq_abort;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started_q && !in_reset_q) begin
      // Pairing of fail entries and chain entries
      a_chain_head_flag : assert (cmp_ep_fail_head_chain == (cmp_ep_chain_count != '0));
      a_chain_count_paired :
      assert (chain_q ? (FailCountW'(cmp_ep_chain_count) == cmp_ep_fail_count) :
                        (cmp_ep_chain_count == '0));
      a_chain_count_outputs : assert (cmp_seq_chain_count == cmp_ep_chain_count);
      a_chain_push_paired : assert (u_cmp.u_chain.push == (fail_push && chain_q));
      a_chain_pop_paired : assert (u_cmp.u_chain.pop == (fail_pop && chain_q));
      a_chain_push_with_room : assert (!(fail_push && chain_q) || !u_cmp.chain_full);
      a_chain_no_overflow : assert (!chain_q || !cmp_ep_fail_overflow);

      // Chain vectors equal the reference parity of their windows
      a_chain_model_count : assert (!chain_q || (2'(cmp_ep_chain_count) == model_count_q));
      a_chain_head_vector :
      assert ((cmp_ep_chain_count == '0) ? (cmp_ep_chain_head == '0) :
                                           (cmp_ep_chain_head[Watched-1:0] == model_first_q));

      // No compare while the chain buffer is full
      a_chain_no_compare_when_full :
      assert (!(cmp_ep_golden_pop_p && chain_q) ||
              (cmp_seq_chain_count < ChainCountW'(ChainBufDepth)));

      // No snapshot overwritten while one waits for its compare
      a_snapshot_not_overwritten :
      assert (!u_cmp.snapshot_take || (!u_cmp.snapshot_wait_q && !u_cmp.pop_q));
      a_one_window_waiting : assert (ep_seq_abort || !window_end || (outstanding_q <= 3'd1));
      a_older_window_compared : assert (ep_seq_abort || !older_due_q || cmp_ep_golden_pop_p);

      // START empties the chain buffer
      a_chain_empty_after_start :
      assert (!start_q || ((cmp_ep_chain_count == '0) && !cmp_ep_fail_head_chain &&
                           (cmp_ep_chain_head == '0)));

      // No unload slot in the cycle after an abort
      a_no_unload_after_abort : assert (!abort_q || !seq_cmp_unload_p);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic longest;

  assign longest = (cfg_q.chain_len_m1 == ChainLenW'(2)) && (cfg_q.divider_m1 == DividerW'(1)) &&
                   (cfg_q.settle == SettleW'(2)) && !cfg_q.launch_shift;

  always_comb begin
    if (started_q && !in_reset_q) begin
      c_chain_full_wait :
      cover (chain_q && (cmp_ep_chain_count == ChainCountW'(2)) && u_cmp.snapshot_wait_q &&
             ep_cmp_golden_valid);
      c_chain_seq_wait :
      cover (chain_q && seq_ep_stall && (cmp_seq_chain_count == ChainCountW'(2)));
      c_chain_push_and_pop : cover (u_cmp.u_chain.push && u_cmp.u_chain.pop);
      c_window_end_older_waiting : cover (chain_q && window_end && (outstanding_q == 3'd1));
      c_chain_start_clear : cover (ep_seq_start_p && (cmp_ep_chain_count != '0));
      c_chain_abort_full : cover (ep_seq_abort && (cmp_ep_chain_count == ChainCountW'(2)));
      c_chain_longest_compare : cover (chain_q && longest && cmp_ep_golden_pop_p);
    end
  end

endmodule
