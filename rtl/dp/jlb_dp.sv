// ============================================================================
// jlb_dp.sv
// Pattern path of one domain cluster
// ============================================================================

module jlb_dp
  import jlb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Session control
    input  session_cfg_t                   ep_dp_cfg,
    input  logic                           ep_seq_start_p,
    input  logic                           ep_seq_abort,
    input  logic                           iso_seq_force_clk,
    // Seeds
    input  logic                           ep_dp_seed_valid,
    input  seed_entry_t                    ep_dp_seed,
    output logic                           seq_ep_seed_pop_p,
    // Sequencer status
    output logic                           seq_ep_busy,
    output logic                           seq_ep_done_p,
    output logic                           seq_ep_pattern_p,
    output logic         [   PatternW-1:0] seq_ep_patterns_done,
    output logic                           seq_ep_stall,
    // Golden signatures and results
    input  logic                           ep_cmp_golden_valid,
    input  logic         [      MisrW-1:0] ep_cmp_golden,
    output logic                           cmp_ep_golden_pop_p,
    output logic                           cmp_ep_compare_p,
    output logic                           cmp_ep_compare_fail,
    output logic                           cmp_ep_idle,
    output logic         [    WindowW-1:0] cmp_ep_windows_done,
    output logic         [    WindowW-1:0] cmp_ep_windows_failed,
    output logic         [      MisrW-1:0] cmp_ep_snapshot,
    // Fail log
    output logic                           cmp_ep_fail_valid,
    output fail_entry_t                    cmp_ep_fail_head,
    output logic         [ FailIndexW-1:0] cmp_ep_fail_head_index,
    output logic         [ FailCountW-1:0] cmp_ep_fail_count,
    output logic                           cmp_ep_fail_overflow,
    input  logic                           ep_cmp_fail_remove_p,
    input  logic         [ FailIndexW-1:0] ep_cmp_fail_remove_index,
    // Chain capture
    output logic                           cmp_ep_fail_head_chain,
    output logic         [  NumChains-1:0] cmp_ep_chain_head,
    output logic         [ChainCountW-1:0] cmp_ep_chain_count,
    // Static mask
    input  logic         [  NumChains-1:0] ep_dp_static_mask,
    // Domain
    output logic         [  NumChains-1:0] dom_scan_in,
    input  logic         [  NumChains-1:0] dom_scan_out,
    output logic                           dom_scan_en,
    output logic                           dom_clk_en
);

  logic                   seq_prpg_load_p;
  logic                   seq_prpg_step_p;
  logic                   seq_mask_hold_p;
  logic                   seq_mask_load_p;
  logic                   seq_cmp_unload_p;
  logic                   seq_cmp_window_end_p;
  logic [   PatternW-1:0] seq_cmp_last_pattern;
  logic [  NumChains-1:0] mask_cmp_mask;
  logic [ChainCountW-1:0] cmp_seq_chain_count;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  jlb_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ep_dp_cfg           (ep_dp_cfg),
      .ep_seq_start_p      (ep_seq_start_p),
      .ep_seq_abort        (ep_seq_abort),
      .iso_seq_force_clk   (iso_seq_force_clk),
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

  // ==========================================================================
  // Pattern generator
  // ==========================================================================

  jlb_prpg u_prpg (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_prpg_load_p(seq_prpg_load_p),
      .ep_prpg_seed   (ep_dp_seed.prpg_seed),
      .seq_prpg_step_p(seq_prpg_step_p),
      .dom_scan_in    (dom_scan_in)
  );

  // ==========================================================================
  // Masking
  // ==========================================================================

  jlb_mask u_mask (
      .clk              (clk),
      .rst_n            (rst_n),
      .ep_dp_static_mask(ep_dp_static_mask),
      .ep_mask_seed     (ep_dp_seed.mask_seed),
      .seq_mask_hold_p  (seq_mask_hold_p),
      .seq_mask_load_p  (seq_mask_load_p),
      .seq_mask_step_p  (seq_cmp_unload_p),
      .mask_cmp_mask    (mask_cmp_mask)
  );

  // ==========================================================================
  // Compaction and compare
  // ==========================================================================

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

endmodule
