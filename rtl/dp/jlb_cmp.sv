// ============================================================================
// jlb_cmp.sv
// Response compaction, signature windows and fail log
// ============================================================================

module jlb_cmp
  import jlb_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Session control
    input  logic                          ep_cmp_window_reset,
    input  logic                          ep_cmp_chain_capture,
    input  logic                          ep_seq_start_p,
    input  logic                          ep_seq_abort,
    // Unload slots and mask
    input  logic                          seq_cmp_unload_p,
    input  logic                          seq_cmp_window_end_p,
    input  logic        [   PatternW-1:0] seq_cmp_last_pattern,
    input  logic        [  NumChains-1:0] mask_cmp_mask,
    input  logic        [  NumChains-1:0] dom_scan_out,
    // Golden signatures
    input  logic                          ep_cmp_golden_valid,
    input  logic        [      MisrW-1:0] ep_cmp_golden,
    output logic                          cmp_ep_golden_pop_p,
    // Results
    output logic                          cmp_ep_compare_p,
    output logic                          cmp_ep_compare_fail,
    output logic                          cmp_ep_idle,
    output logic        [    WindowW-1:0] cmp_ep_windows_done,
    output logic        [    WindowW-1:0] cmp_ep_windows_failed,
    output logic        [      MisrW-1:0] cmp_ep_snapshot,
    // Fail log
    output logic                          cmp_ep_fail_valid,
    output fail_entry_t                   cmp_ep_fail_head,
    output logic        [ FailIndexW-1:0] cmp_ep_fail_head_index,
    output logic        [ FailCountW-1:0] cmp_ep_fail_count,
    output logic                          cmp_ep_fail_overflow,
    input  logic                          ep_cmp_fail_remove_p,
    input  logic        [ FailIndexW-1:0] ep_cmp_fail_remove_index,
    // Chain capture
    output logic                          cmp_ep_fail_head_chain,
    output logic        [  NumChains-1:0] cmp_ep_chain_head,
    output logic        [ChainCountW-1:0] cmp_ep_chain_count,
    output logic        [ChainCountW-1:0] cmp_seq_chain_count
);

  // ==========================================================================
  // Session mode
  // ==========================================================================

  logic chain_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_session_q <= 1'b0;
    end else if (ep_seq_start_p) begin
      chain_session_q <= ep_cmp_chain_capture;
    end
  end

  // ==========================================================================
  // Sample stage
  // ==========================================================================

  logic                 sample_valid_q;
  logic                 sample_valid_d;
  logic                 sample_end_q;
  logic [ PatternW-1:0] sample_pattern_q;
  logic [NumChains-1:0] sample_q;

  assign sample_valid_d = seq_cmp_unload_p & ~ep_seq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
      sample_end_q   <= 1'b0;
    end else begin
      sample_valid_q <= sample_valid_d;
      sample_end_q   <= seq_cmp_window_end_p;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_cmp_unload_p) begin
      sample_q         <= dom_scan_out;
      sample_pattern_q <= seq_cmp_last_pattern;
    end
  end

  // ==========================================================================
  // Compactor stage
  // ==========================================================================

  logic                compact_valid_q;
  logic                compact_valid_d;
  logic                compact_end_q;
  logic [PatternW-1:0] compact_pattern_q;
  logic [   CompW-1:0] compacted;

  assign compact_valid_d = sample_valid_q & ~ep_seq_abort;

  jlb_cmp_compactor u_compactor (
      .clk         (clk),
      .sample_valid(sample_valid_q),
      .sample      (sample_q),
      .mask        (mask_cmp_mask),
      .compacted   (compacted)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_valid_q <= 1'b0;
      compact_end_q   <= 1'b0;
    end else begin
      compact_valid_q <= compact_valid_d;
      compact_end_q   <= sample_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid_q) begin
      compact_pattern_q <= sample_pattern_q;
    end
  end

  // ==========================================================================
  // MISR and snapshot
  // ==========================================================================

  logic        misr_update;
  logic        snapshot_take;
  fail_entry_t snapshot;

  assign misr_update   = compact_valid_q & ~ep_seq_abort;
  assign snapshot_take = misr_update & compact_end_q;

  jlb_cmp_misr u_misr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (ep_seq_start_p),
      .update_p    (misr_update),
      .window_end  (compact_end_q),
      .window_reset(ep_cmp_window_reset),
      .last_pattern(compact_pattern_q),
      .compacted   (compacted),
      .snapshot    (snapshot)
  );

  // ==========================================================================
  // Golden compare
  // ==========================================================================

  // A snapshot waits for its golden entry, pops it and is compared in the
  // cycle of the pop, while the endpoint still shows the popped entry. The
  // pop is registered, so that stale entry must not start a second compare.
  // In a chain capture session the pop also waits for a free chain buffer
  // entry. Only a compare pushes to that buffer, and no pop is decided in the
  // cycle of a compare, so the count seen here is current and can only fall
  // before the push.
  logic snapshot_wait_q;
  logic snapshot_wait_d;
  logic pop_q;
  logic pop_d;
  logic chain_full;
  logic chain_room;
  logic mismatch;
  logic compare_q;
  logic compare_fail_q;

  assign chain_room = ~(chain_session_q & chain_full);
  assign pop_d = ep_cmp_golden_valid & ~pop_q & ~ep_seq_abort & chain_room &
                 (snapshot_wait_q | snapshot_take);
  assign mismatch = (snapshot.signature != ep_cmp_golden);

  always_comb begin
    snapshot_wait_d = snapshot_wait_q;
    if (snapshot_take) begin
      snapshot_wait_d = 1'b1;
    end
    if (pop_d) begin
      snapshot_wait_d = 1'b0;
    end
    if (ep_seq_abort || ep_seq_start_p) begin
      snapshot_wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_wait_q <= 1'b0;
      pop_q           <= 1'b0;
      compare_q       <= 1'b0;
    end else begin
      snapshot_wait_q <= snapshot_wait_d;
      pop_q           <= pop_d;
      compare_q       <= pop_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_fail_q <= 1'b0;
    end else if (ep_seq_start_p) begin
      compare_fail_q <= 1'b0;
    end else if (pop_q) begin
      compare_fail_q <= mismatch;
    end
  end

  // ==========================================================================
  // Counts and overflow
  // ==========================================================================

  logic [WindowW-1:0] windows_done_q;
  logic [WindowW-1:0] windows_failed_q;
  logic               overflow_q;
  logic               fail_full;
  logic               fail_push;
  logic               window_failed;

  assign window_failed = pop_q & mismatch;
  assign fail_push     = window_failed & ~overflow_q & ~fail_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_done_q   <= '0;
      windows_failed_q <= '0;
      overflow_q       <= 1'b0;
    end else if (ep_seq_start_p) begin
      windows_done_q   <= '0;
      windows_failed_q <= '0;
      overflow_q       <= 1'b0;
    end else if (pop_q) begin
      windows_done_q <= windows_done_q + 1'b1;
      if (mismatch) begin
        windows_failed_q <= windows_failed_q + 1'b1;
      end
      // The first failing window that finds the log full ends logging for
      // the session, so the log keeps the first failures without a gap.
      if (mismatch && fail_full) begin
        overflow_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fail log
  // ==========================================================================

  logic fail_removed_p;

  jlb_cmp_fail_fifo u_fail_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (ep_seq_start_p),
      .push_p      (fail_push),
      .push_entry  (snapshot),
      .push_chain  (chain_session_q),
      .remove_p    (ep_cmp_fail_remove_p),
      .remove_index(ep_cmp_fail_remove_index),
      .removed_p   (fail_removed_p),
      .head_valid  (cmp_ep_fail_valid),
      .head        (cmp_ep_fail_head),
      .head_chain  (cmp_ep_fail_head_chain),
      .head_index  (cmp_ep_fail_head_index),
      .count       (cmp_ep_fail_count),
      .full        (fail_full)
  );

  // ==========================================================================
  // Chain capture
  // ==========================================================================

  logic                   chain_sample_valid;
  logic                   chain_snapshot_take;
  logic                   chain_compare;
  logic                   chain_push;
  logic                   chain_pop;
  logic [ChainCountW-1:0] chain_count;

  // The parity is not stopped by an abort, which keeps the abort off its
  // 512 enables. After an abort no snapshot is taken, and START restarts it.
  assign chain_sample_valid  = sample_valid_q & chain_session_q;
  assign chain_snapshot_take = snapshot_take & chain_session_q;
  assign chain_compare       = pop_q & chain_session_q;
  assign chain_push          = fail_push & chain_session_q;
  assign chain_pop           = fail_removed_p & cmp_ep_fail_head_chain;

  jlb_cmp_chain u_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_p      (ep_seq_start_p),
      .sample_valid (chain_sample_valid),
      .sample_end   (sample_end_q),
      .sample       (sample_q),
      .mask         (mask_cmp_mask),
      .snapshot_take(chain_snapshot_take),
      .compare_p    (chain_compare),
      .push_p       (chain_push),
      .pop_p        (chain_pop),
      .head         (cmp_ep_chain_head),
      .count        (chain_count),
      .full         (chain_full)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= ~(sample_valid_d | compact_valid_d | snapshot_wait_d | pop_d | pop_q);
    end
  end

  assign cmp_ep_golden_pop_p   = pop_q;
  assign cmp_ep_compare_p      = compare_q;
  assign cmp_ep_compare_fail   = compare_fail_q;
  assign cmp_ep_idle           = idle_q;
  assign cmp_ep_windows_done   = windows_done_q;
  assign cmp_ep_windows_failed = windows_failed_q;
  assign cmp_ep_snapshot       = snapshot.signature;
  assign cmp_ep_fail_overflow  = overflow_q;
  assign cmp_ep_chain_count    = chain_count;
  assign cmp_seq_chain_count   = chain_count;

endmodule
