// ============================================================================
// jlb_cdc_hs_loss_formal.sv
// Formal harness for the crossing's drop report
// ============================================================================

module jlb_cdc_hs_loss_formal (
    input logic a_clk,
    input logic a_rst_n,
    input logic a_valid,
    input logic b_clk,
    input logic b_rst_n,
    input logic b_ready,
    input logic watch
);

  // ==========================================================================
  // Both resets asserted at the start, then free
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge a_clk) started_q <= 1'b1;

  // The data registers are not reset and no control logic reads them, so
  // starting them at zero removes no behavior. The marker below then
  // appears only in the watched word.
  always_comb begin
    if (!started_q) begin
      assume (!a_rst_n && !b_rst_n);
      assume (u_cdc.src_dst_data_q == 1'b0);
      assume (u_cdc.dst_data_q == 1'b0);
    end
  end

  // ==========================================================================
  // Crossing
  // ==========================================================================

  logic src_ready;
  logic src_drop_p;
  logic src_marker;
  logic dst_valid;
  logic dst_data;

  jlb_cdc_hs #(
      .Width(1)
  ) u_cdc (
      .src_clk   (a_clk),
      .src_rst_n (a_rst_n),
      .src_valid (a_valid),
      .src_ready (src_ready),
      .src_data  (src_marker),
      .src_drop_p(src_drop_p),
      .dst_clk   (b_clk),
      .dst_rst_n (b_rst_n),
      .dst_valid (dst_valid),
      .dst_ready (b_ready),
      .dst_data  (dst_data)
  );

  // ==========================================================================
  // Watched request
  // ==========================================================================

  // The fire chosen by the free input watch is the only one that carries a
  // set marker, so a word handed over with the marker set is that request and
  // no other. Every fire can be the watched one, so the property covers all.
  logic src_fire;
  logic watch_fire;
  logic watched_q = 1'b0;
  logic taken_q = 1'b0;
  logic drop_q = 1'b0;
  logic src_reset_q;

  assign src_fire   = a_valid && src_ready;
  assign src_marker = watch && !watched_q;
  assign watch_fire = src_fire && src_marker;

  always_ff @(posedge a_clk) begin
    if (watch_fire) watched_q <= 1'b1;
  end

  always_ff @(posedge b_clk) begin
    if (dst_valid && b_ready && dst_data) taken_q <= 1'b1;
  end

  // Drop and reset count from the watched fire. The property is read at the
  // next fire, and once it holds there the flags keep it true.
  always_ff @(posedge a_clk) begin
    if (watched_q && src_drop_p) drop_q <= 1'b1;
  end

  always_ff @(posedge a_clk or negedge a_rst_n) begin
    if (!a_rst_n) src_reset_q <= 1'b1;
    else if (watch_fire) src_reset_q <= 1'b0;
  end

  // ==========================================================================
  // Property
  // ==========================================================================

  // a destination reset loses a word only with a drop report, so a new
  // request follows a taken word, a drop or a source reset
  always_comb begin
    if (started_q) begin
      a_no_silent_loss : assert (!src_fire || !watched_q || taken_q || drop_q || src_reset_q);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // These are proved with the property and cut the search by about a third.
  // The state codes and settle count repeat the crossing's own, because the
  // frontend cannot reach its enum constants by path.
  localparam logic [1:0] SourceClose = 2'd0;
  localparam logic [1:0] SourceRun = 2'd2;
  localparam logic [1:0] UnusedState = 2'd3;
  localparam logic [2:0] SettleBeats = 3'd4;

  logic outstanding;

  assign outstanding = watched_q && !taken_q && !drop_q && !src_reset_q;

  always_comb begin
    if (started_q) begin
      h_encoding :
      assert (u_cdc.src_state_q != UnusedState && u_cdc.dst_state_q != UnusedState &&
              u_cdc.src_settle_q <= SettleBeats && u_cdc.dst_settle_q <= SettleBeats);

      // the watched word stays held and the source busy until it is excused
      if (outstanding) begin
        h_source_holds : assert (u_cdc.src_dst_data_q);
        h_destination_holds : assert (!u_cdc.dst_valid_q || u_cdc.dst_data_q);
        h_source_waits :
        assert ((u_cdc.src_state_q == SourceRun && u_cdc.src_busy) ||
                (u_cdc.src_state_q == SourceClose && u_cdc.src_drop_q));
      end
    end
  end

endmodule
