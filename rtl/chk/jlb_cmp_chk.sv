// ============================================================================
// jlb_cmp_chk.sv
// Assertions for compaction, signature and compare
// ============================================================================

module jlb_cmp_chk
  import jlb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ep_seq_start_p,
    input logic ep_seq_abort,
    input logic seq_cmp_unload_p,
    input logic ep_cmp_golden_valid,
    input logic misr_update,
    input logic snapshot_take,
    input logic snapshot_wait_q,
    input logic pop_q,
    input logic fail_push,
    input logic fail_full,
    input logic cmp_ep_idle,
    input logic sample_valid_q,
    input logic [NumChains-1:0] sample_q,
    input logic [NumChains-1:0] mask_cmp_mask,
    input logic [CompW-1:0] compacted,
    input logic compact_end_q,
    input logic [PatternW-1:0] compact_pattern_q,
    input logic ep_cmp_window_reset,
    input fail_entry_t snapshot,
    input logic mismatch,
    input logic overflow_q,
    input logic compare_q,
    input logic compare_fail_q,
    input logic seq_cmp_window_end_p,
    input logic [NumChains-1:0] dom_scan_out,
    input logic chain_session_q,
    input logic chain_push,
    input logic chain_pop,
    input logic chain_full,
    input logic [ChainCountW-1:0] chain_count,
    input logic fail_removed_p,
    input logic [FailCountW-1:0] cmp_ep_fail_count,
    input logic cmp_ep_fail_head_chain,
    input logic [NumChains-1:0] cmp_ep_chain_head
);

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  a_misr_on_unload_slot :
  assert property (@(posedge clk) disable iff (in_reset_q) misr_update |-> $past(
      seq_cmp_unload_p, 2
  ) && !ep_seq_abort)
  else $error("jlb_cmp: MISR update outside an unload slot");

  a_no_misr_after_abort :
  assert property (@(posedge clk) disable iff (in_reset_q) $past(ep_seq_abort) |-> !misr_update)
  else $error("jlb_cmp: MISR update after abort");

  a_snapshot_not_overwritten :
  assert property (@(posedge clk) disable iff (in_reset_q)
    snapshot_take |-> !snapshot_wait_q && !pop_q)
  else $error("jlb_cmp: snapshot overwritten before its compare");

  a_pop_with_golden :
  assert property (@(posedge clk) disable iff (in_reset_q) pop_q |-> $past(
      ep_cmp_golden_valid
  ) && ($past(
      snapshot_wait_q
  ) || $past(
      snapshot_take
  )))
  else $error("jlb_cmp: golden popped without a golden entry or snapshot");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (in_reset_q) fail_push |-> !fail_full)
  else $error("jlb_cmp: fail log pushed while full");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_seq_start_p)
    cmp_ep_idle |-> !snapshot_wait_q && !pop_q)
  else $error("jlb_cmp: idle with a compare pending");

  // The sequencer passes on no unload slot in the cycle after an abort
  a_no_unload_after_abort :
  assert property (@(posedge clk) disable iff (in_reset_q) ep_seq_abort |=> !seq_cmp_unload_p)
  else $error("jlb_cmp: unload slot in the cycle after an abort");

  // ==========================================================================
  // Chain capture
  // ==========================================================================

  a_chain_head_flag :
  assert property (@(posedge clk) disable iff (in_reset_q)
    cmp_ep_fail_head_chain == (chain_count != '0))
  else $error("jlb_cmp: chain flag of the fail head differs from the chain buffer fill");

  a_chain_count_paired :
  assert property (@(posedge clk) disable iff (in_reset_q)
    chain_session_q ? (FailCountW'(chain_count) == cmp_ep_fail_count) : (chain_count == '0))
  else $error("jlb_cmp: chain buffer and fail log fill differ");

  a_chain_push_with_fail :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (fail_push && chain_session_q) |-> !chain_full)
  else $error("jlb_cmp: failing window finds the chain buffer full");

  a_chain_remove_with_fail :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (fail_removed_p && chain_session_q) |-> cmp_ep_fail_head_chain && (chain_count != '0))
  else $error("jlb_cmp: fail entry removed without its chain entry");

  a_chain_head_zero_when_empty :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (chain_count == '0) |-> (cmp_ep_chain_head == '0))
  else $error("jlb_cmp: chain head not zero with the chain buffer empty");

  a_chain_no_compare_when_full :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (pop_q && chain_session_q) |-> !chain_full)
  else $error("jlb_cmp: window compared while the chain buffer is full");

  a_chain_empty_after_start :
  assert property (@(posedge clk) disable iff (in_reset_q)
    ep_seq_start_p |=> (chain_count == '0) && !cmp_ep_fail_head_chain)
  else $error("jlb_cmp: chain buffer not empty after START");

  // Reference parity of each window, taken from the unit's inputs. It clears
  // after the window end, where the unit overwrites at the next window's
  // first slot, and it feeds a two-entry copy of the chain buffer.
  logic                                           model_valid_q;
  logic                                           model_end_q;
  logic        [    NumChains-1:0]                model_sample_q;
  logic        [    NumChains-1:0]                model_parity_q;
  logic        [    NumChains-1:0]                model_window_q;
  logic        [    NumChains-1:0]                model_observed;
  logic        [ChainBufDepth-1:0][NumChains-1:0] model_entries_q;
  int unsigned                                    model_count_q;

  assign model_observed = model_sample_q & ~mask_cmp_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= 1'b0;
      model_end_q   <= 1'b0;
    end else begin
      model_valid_q <= seq_cmp_unload_p && !ep_seq_abort;
      model_end_q   <= seq_cmp_window_end_p;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_cmp_unload_p) begin
      model_sample_q <= dom_scan_out;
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

  always_ff @(posedge clk or negedge rst_n) begin
    logic        [ChainBufDepth-1:0][NumChains-1:0] entries;
    int unsigned                                    count;
    if (!rst_n) begin
      model_count_q <= 0;
    end else if (ep_seq_start_p) begin
      model_count_q <= 0;
    end else begin
      entries = model_entries_q;
      count   = model_count_q;
      if (chain_pop && (count != 0)) begin
        entries[0] = entries[1];
        count      = count - 1;
      end
      if (chain_push && (model_count_q < ChainBufDepth)) begin
        entries[count] = model_window_q;
        count          = count + 1;
      end
      model_entries_q <= entries;
      model_count_q   <= count;
    end
  end

  a_chain_vector :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (int'(chain_count) == model_count_q) &&
    ((model_count_q == 0) || (cmp_ep_chain_head == model_entries_q[0])))
  else $error("jlb_cmp: chain buffer head differs from the reference parity");

  // ==========================================================================
  // Formal properties in simulation
  // ==========================================================================

  // A shadow compactor sees the sample with one or two chains inverted. The
  // chains walk over every index and every distance as samples go by.
  localparam int unsigned ChainIdxW = $clog2(NumChains);

  logic [ChainIdxW-1:0] first_chain_q;
  logic [ChainIdxW-1:0] chain_distance_q;
  logic [ChainIdxW-1:0] second_chain;
  logic [NumChains-1:0] chain_error;
  logic                 error_unmasked_q;
  logic                 error_sampled_q;
  logic [    CompW-1:0] faulty_compacted;

  assign second_chain = first_chain_q + chain_distance_q;

  always_comb begin
    chain_error = '0;
    chain_error[first_chain_q] = 1'b1;
    chain_error[second_chain] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_chain_q    <= '0;
      chain_distance_q <= '0;
      error_unmasked_q <= 1'b0;
      error_sampled_q  <= 1'b0;
    end else begin
      error_sampled_q <= sample_valid_q;
      if (sample_valid_q) begin
        error_unmasked_q <= (chain_error & mask_cmp_mask) == '0;
        first_chain_q    <= first_chain_q + 1'b1;
        if (first_chain_q == '1) chain_distance_q <= chain_distance_q + 1'b1;
      end
    end
  end

  jlb_cmp_compactor u_faulty_compactor (
      .clk         (clk),
      .sample_valid(sample_valid_q),
      .sample      (sample_q ^ chain_error),
      .mask        (mask_cmp_mask),
      .compacted   (faulty_compacted)
  );

  a_chain_error_seen :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (error_sampled_q && error_unmasked_q) |-> (faulty_compacted != compacted))
  else $error("jlb_cmp: chain error not seen at the compactor output");

  // Two shadow signature registers take the compacted stream XOR a
  // pseudo-random error stream, and the error stream alone
  logic        [CompW-1:0] error_stream_q;
  logic        [CompW-1:0] error_shift_1;
  logic        [CompW-1:0] error_shift_2;
  fail_entry_t             faulty_snapshot;
  fail_entry_t             error_snapshot;

  // xorshift64
  assign error_shift_1 = error_stream_q ^ (error_stream_q << 13);
  assign error_shift_2 = error_shift_1 ^ (error_shift_1 >> 7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_stream_q <= CompW'(64'h9E37_79B9_7F4A_7C15);
    else error_stream_q <= error_shift_2 ^ (error_shift_2 << 17);
  end

  jlb_cmp_misr u_faulty_misr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (ep_seq_start_p),
      .update_p    (misr_update),
      .window_end  (compact_end_q),
      .window_reset(ep_cmp_window_reset),
      .last_pattern(compact_pattern_q),
      .compacted   (compacted ^ error_stream_q),
      .snapshot    (faulty_snapshot)
  );

  jlb_cmp_misr u_error_misr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (ep_seq_start_p),
      .update_p    (misr_update),
      .window_end  (compact_end_q),
      .window_reset(ep_cmp_window_reset),
      .last_pattern(compact_pattern_q),
      .compacted   (error_stream_q),
      .snapshot    (error_snapshot)
  );

  a_misr_linear :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (snapshot.signature ^ faulty_snapshot.signature) == error_snapshot.signature)
  else $error("jlb_cmp: signature of an error stream does not add linearly");
  // Cover points
  // ==========================================================================

  // Window modes and compare results
  c_window_cumulative :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_take && !ep_cmp_window_reset);
  c_window_reset :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_take && ep_cmp_window_reset);
  c_window_pass :
  cover property (@(posedge clk) disable iff (in_reset_q) compare_q && !compare_fail_q);
  c_window_fail :
  cover property (@(posedge clk) disable iff (in_reset_q) compare_q && compare_fail_q);
  c_golden_late :
  cover property (@(posedge clk) disable iff (in_reset_q) snapshot_wait_q && !ep_cmp_golden_valid);

  // Fail log overflow
  c_fail_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) pop_q && mismatch && fail_full && !overflow_q);
  c_fail_after_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) pop_q && mismatch && overflow_q);

  // Abort with a window signature still waiting for its golden entry
  c_abort_drops_snapshot :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_seq_abort && snapshot_wait_q);

  // Abort in an unload slot
  c_abort_in_unload :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_seq_abort && seq_cmp_unload_p);

  // Chain buffer
  c_chain_push :
  cover property (@(posedge clk) disable iff (in_reset_q) chain_push);
  c_chain_remove :
  cover property (@(posedge clk) disable iff (in_reset_q) chain_pop);
  c_chain_push_and_remove :
  cover property (@(posedge clk) disable iff (in_reset_q) chain_push && chain_pop);
  c_chain_full_wait :
  cover property (@(posedge clk) disable iff (in_reset_q)
    chain_session_q && chain_full && snapshot_wait_q && ep_cmp_golden_valid);
  c_chain_start_clear :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_seq_start_p && (chain_count != '0));
  c_chain_abort_full :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_seq_abort && chain_full);

endmodule

bind jlb_cmp jlb_cmp_chk u_jlb_cmp_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ep_seq_start_p        (ep_seq_start_p),
    .ep_seq_abort          (ep_seq_abort),
    .seq_cmp_unload_p      (seq_cmp_unload_p),
    .ep_cmp_golden_valid   (ep_cmp_golden_valid),
    .misr_update           (misr_update),
    .snapshot_take         (snapshot_take),
    .snapshot_wait_q       (snapshot_wait_q),
    .pop_q                 (pop_q),
    .fail_push             (fail_push),
    .fail_full             (fail_full),
    .cmp_ep_idle           (cmp_ep_idle),
    .sample_valid_q        (sample_valid_q),
    .sample_q              (sample_q),
    .mask_cmp_mask         (mask_cmp_mask),
    .compacted             (compacted),
    .compact_end_q         (compact_end_q),
    .compact_pattern_q     (compact_pattern_q),
    .ep_cmp_window_reset   (ep_cmp_window_reset),
    .snapshot              (snapshot),
    .mismatch              (mismatch),
    .overflow_q            (overflow_q),
    .compare_q             (compare_q),
    .compare_fail_q        (compare_fail_q),
    .seq_cmp_window_end_p  (seq_cmp_window_end_p),
    .dom_scan_out          (dom_scan_out),
    .chain_session_q       (chain_session_q),
    .chain_push            (chain_push),
    .chain_pop             (chain_pop),
    .chain_full            (chain_full),
    .chain_count           (chain_count),
    .fail_removed_p        (fail_removed_p),
    .cmp_ep_fail_count     (cmp_ep_fail_count),
    .cmp_ep_fail_head_chain(cmp_ep_fail_head_chain),
    .cmp_ep_chain_head     (cmp_ep_chain_head)
);
