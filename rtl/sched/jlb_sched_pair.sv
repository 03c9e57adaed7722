// ============================================================================
// jlb_sched_pair.sv
// Seed push hold for seed and golden pairing
// ============================================================================

module jlb_sched_pair
  import jlb_pkg::*;
#(
    parameter int unsigned GoldenWaitCycles = 20
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // session settings
    input  logic                 admit_pair_start_p,
    input  logic [  WindowW-1:0] admit_pair_window_len,
    input  logic [ChainLenW-1:0] ctx_pair_chain_len_m1,
    input  logic [ DividerW-1:0] ctx_pair_divider_m1,
    input  logic [  ReseedW-1:0] ctx_pair_reseed_interval,
    input  logic [  WindowW-1:0] ctx_pair_window_len,
    // push state
    input  logic                 ctx_pair_running,
    input  logic                 ctx_pair_seed_ok,
    input  logic                 ctx_pair_golden_credit,
    input  logic                 ctx_pair_goldens_all_sent,
    input  logic                 ctx_pair_seed_pop,
    input  logic                 ctx_pair_golden_pop,
    output logic                 pair_ctx_golden_wait
);

  localparam int unsigned PatternSumW = 18;
  localparam int unsigned WaitCountW = $clog2(GoldenWaitCycles + 1);
  localparam int unsigned ShiftW = ChainLenW + DividerW + 2;
  localparam int unsigned IntervalShiftW = ShiftW + ReseedW;
  localparam int unsigned GoldenHoldMinShift = 32;

  // A seed credit can come back in a STATUS that leaves a few cycles before
  // the compare of the same boundary frees the golden entry. A seed push is
  // then held for up to GoldenWaitCycles, so the seed and the golden it
  // pairs with go out as one 5-word WRITE instead of two packets.
  logic [PatternSumW-1:0] seed_next_start_q;
  logic [PatternSumW-1:0] golden_next_end_q;
  logic                   golden_paired_q;
  logic [ WaitCountW-1:0] golden_wait_q;
  logic [     ShiftW-1:0] pattern_shift_q;
  logic                   golden_hold_enable_q;

  // The hold is kept for sessions of at least GoldenHoldMinShift shift cycles
  // per reseed interval. Shorter intervals leave no room for it in the reseed
  // slack. Both products settle long before the preload is done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_shift_q      <= '0;
      golden_hold_enable_q <= 1'b0;
    end else begin
      pattern_shift_q <= (ShiftW'(ctx_pair_chain_len_m1) + 1'b1) *
                         (ShiftW'(ctx_pair_divider_m1) + 1'b1);
      golden_hold_enable_q <= (IntervalShiftW'(pattern_shift_q) *
                               IntervalShiftW'(ctx_pair_reseed_interval)) >=
                              IntervalShiftW'(GoldenHoldMinShift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_next_start_q <= '0;
      golden_next_end_q <= '0;
      golden_paired_q   <= 1'b0;
    end else if (admit_pair_start_p) begin
      seed_next_start_q <= '0;
      golden_next_end_q <= PatternSumW'(admit_pair_window_len);
      golden_paired_q   <= 1'b0;
    end else begin
      if (ctx_pair_seed_pop) begin
        seed_next_start_q <= seed_next_start_q + PatternSumW'(ctx_pair_reseed_interval);
      end
      if (ctx_pair_golden_pop) begin
        golden_next_end_q <= golden_next_end_q + PatternSumW'(ctx_pair_window_len);
      end
      golden_paired_q <= (golden_next_end_q <= seed_next_start_q);
    end
  end

  assign pair_ctx_golden_wait = golden_hold_enable_q && ctx_pair_running && ctx_pair_seed_ok &&
                                !ctx_pair_golden_credit && !ctx_pair_goldens_all_sent &&
                                golden_paired_q &&
                                (golden_wait_q != WaitCountW'(GoldenWaitCycles));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      golden_wait_q <= '0;
    end else if (admit_pair_start_p || ctx_pair_seed_pop) begin
      golden_wait_q <= '0;
    end else if (pair_ctx_golden_wait) begin
      golden_wait_q <= golden_wait_q + 1'b1;
    end
  end

endmodule
