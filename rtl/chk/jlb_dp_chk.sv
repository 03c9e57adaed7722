// ============================================================================
// jlb_dp_chk.sv
// Assertions between the sequencer and the compare unit
// ============================================================================

module jlb_dp_chk
  import jlb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   chain_capture,
    input logic                   ep_seq_start_p,
    input logic                   ep_seq_abort,
    input logic                   seq_cmp_unload_p,
    input logic                   seq_cmp_window_end_p,
    input logic                   cmp_ep_golden_pop_p,
    input logic [ChainCountW-1:0] cmp_seq_chain_count,
    input logic [  NumChains-1:0] dom_scan_in,
    input logic                   dom_scan_en,
    input logic                   dom_clk_en
);

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Windows on their way to compare
  // ==========================================================================

  // Window-end slots passed to the compare unit and not yet popped. The
  // compare unit writes the snapshot two cycles after the slot, so an older
  // window still waiting at a window end must pop in that cycle or the next.
  logic [1:0] outstanding_q;
  logic       window_end;
  logic       older_due_q;
  logic       chain_q;

  assign window_end = seq_cmp_unload_p && seq_cmp_window_end_p && !ep_seq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      older_due_q   <= 1'b0;
      chain_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + 2'(window_end) - 2'(cmp_ep_golden_pop_p);
      older_due_q   <= window_end && (outstanding_q == 2'd1) && !cmp_ep_golden_pop_p;
      if (ep_seq_abort || ep_seq_start_p) begin
        outstanding_q <= '0;
        older_due_q   <= 1'b0;
      end
      if (ep_seq_start_p) begin
        chain_q <= chain_capture;
      end
    end
  end

  a_one_window_waiting :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_seq_abort)
    window_end |-> (outstanding_q <= 2'd1))
  else $error("jlb_dp: window end with two older windows not compared");

  a_older_window_compared :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_seq_abort)
    older_due_q |-> cmp_ep_golden_pop_p)
  else $error("jlb_dp: snapshot written while an older window waits for its compare");

  a_pop_with_window :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_seq_abort)
    cmp_ep_golden_pop_p |-> (outstanding_q != '0))
  else $error("jlb_dp: golden popped with no window on its way");

  // ==========================================================================
  // Scan inputs
  // ==========================================================================

  // A new dom_scan_in value shows only in a shift pulse cycle, so an abort
  // that ends a session leaves it as it was
  a_scan_in_at_shift_pulse :
  assert property (@(posedge clk) disable iff (in_reset_q)
    $changed(dom_scan_in) |-> (dom_clk_en && dom_scan_en))
  else $error("jlb_dp: dom_scan_in changed in a cycle that is no shift pulse");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_window_end_older_waiting :
  cover property (@(posedge clk) disable iff (in_reset_q) window_end && (outstanding_q == 2'd1));
  c_chain_window_end_one_free :
  cover property (@(posedge clk) disable iff (in_reset_q)
    window_end && chain_q && (outstanding_q == 2'd1) && (cmp_seq_chain_count == ChainCountW'(1)));

endmodule

bind jlb_dp jlb_dp_chk u_jlb_dp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .chain_capture       (ep_dp_cfg.chain_capture),
    .ep_seq_start_p      (ep_seq_start_p),
    .ep_seq_abort        (ep_seq_abort),
    .seq_cmp_unload_p    (seq_cmp_unload_p),
    .seq_cmp_window_end_p(seq_cmp_window_end_p),
    .cmp_ep_golden_pop_p (cmp_ep_golden_pop_p),
    .cmp_seq_chain_count (cmp_seq_chain_count),
    .dom_scan_in         (dom_scan_in),
    .dom_scan_en         (dom_scan_en),
    .dom_clk_en          (dom_clk_en)
);
