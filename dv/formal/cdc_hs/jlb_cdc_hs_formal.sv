// ============================================================================
// jlb_cdc_hs_formal.sv
// Formal harness for a pair of handshake clock crossings
// ============================================================================

// ============================================================================
// One crossing with its request tracking
// ============================================================================

module jlb_cdc_hs_formal_lane #(
    parameter int unsigned Width    = 2,
    parameter int unsigned Patience = 0
) (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_valid,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_ready,
    input logic started
);

  // Each request carries its own number, counted over every reset
  logic [Width-1:0] request_number;
  logic             src_ready;
  logic             src_drop_p;
  logic             dst_valid;
  logic [Width-1:0] dst_data;

  jlb_cdc_hs #(
      .Width(Width)
  ) u_cdc (
      .src_clk   (src_clk),
      .src_rst_n (src_rst_n),
      .src_valid (src_valid),
      .src_ready (src_ready),
      .src_data  (request_number),
      .src_drop_p(src_drop_p),
      .dst_clk   (dst_clk),
      .dst_rst_n (dst_rst_n),
      .dst_valid (dst_valid),
      .dst_ready (dst_ready),
      .dst_data  (dst_data)
  );

  // ==========================================================================
  // Request tracking
  // ==========================================================================

  // A request is open from its fire until its capture. The destination
  // notes the number of every word it captures and of every word it hands
  // over. A source reset clears the capture note, because the numbers before
  // it may repeat after a lost request. Both notes are also cleared at the
  // first destination edge that sees a newer request, so numbers that wrap
  // over lost requests never match them. A repeated capture or take of the
  // latest request always finds its note.
  logic             src_fire;
  logic             dst_capture;
  logic             dst_take;
  logic             fired_q = 1'b0;
  logic             captured_valid_q;
  logic [Width-1:0] captured_number_q;
  logic             taken_valid_q = 1'b0;
  logic [Width-1:0] taken_number_q;
  logic             src_reset_seen_q;
  logic             dst_reset_seen_q;
  logic             drop_seen_q = 1'b0;
  logic             open_request;
  logic             latest_taken;
  logic             reset_since_fire;
  logic [Width-1:0] latest_number;

  assign src_fire         = src_valid && src_ready;
  assign dst_capture      = u_cdc.dst_capture;
  assign dst_take         = dst_valid && dst_ready;
  assign latest_number    = request_number - 1'b1;
  assign open_request     = fired_q && !(captured_valid_q && (captured_number_q == latest_number));
  assign latest_taken     = taken_valid_q && (taken_number_q == latest_number);
  assign reset_since_fire = src_reset_seen_q || dst_reset_seen_q || drop_seen_q;

  initial request_number = '0;

  always_ff @(posedge src_clk) begin
    if (src_fire) begin
      request_number <= request_number + 1'b1;
      fired_q        <= 1'b1;
    end
  end

  // A word taken before the source saw a destination reset ends with a drop
  always_ff @(posedge src_clk) begin
    if (src_fire) drop_seen_q <= 1'b0;
    else if (src_drop_p) drop_seen_q <= 1'b1;
  end

  always_ff @(posedge dst_clk or negedge src_rst_n) begin
    if (!src_rst_n) captured_valid_q <= 1'b0;
    else if (dst_capture) captured_valid_q <= 1'b1;
    else if (captured_number_q != latest_number) captured_valid_q <= 1'b0;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_capture) captured_number_q <= u_cdc.src_dst_data_q;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_take) taken_valid_q <= 1'b1;
    else if (taken_number_q != latest_number) taken_valid_q <= 1'b0;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_take) taken_number_q <= dst_data;
  end

  // A reset of either side after the fire may lose the request
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_reset_seen_q <= 1'b1;
    else if (src_fire) src_reset_seen_q <= 1'b0;
  end

  always_ff @(posedge src_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_reset_seen_q <= 1'b1;
    else if (src_fire) dst_reset_seen_q <= 1'b0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The safety properties are proved with both clocks free. The progress
  // check is bounded and runs on its own.
  always_comb begin
    if (started && Patience == 0) begin
      // only the latest request is captured, once, with its own data. A source
      // reset may take the edge of a fire, which then counts here but is lost
      // to the source, so these apply until the next source reset.
      if (!src_reset_seen_q) begin
        a_capture_once : assert (!dst_capture || open_request);
        a_capture_data : assert (!dst_capture || (u_cdc.src_dst_data_q == latest_number));

        // the bundled data holds from the request until its capture
        a_data_stable : assert (!open_request || (u_cdc.src_dst_data_q == latest_number));
      end

      // no word is handed over twice, whatever reset came in between
      a_take_once : assert (!dst_take || !latest_taken);

      // the source register never changes while the destination may sample it
      a_source_quiet_under_capture : assert (!src_fire || !dst_capture);

      // no new request before the last one was captured, unless a reset of
      // either side or a drop came in between
      a_no_overwrite : assert (!src_fire || !open_request || reset_since_fire);
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  // Source edges since the last fire or reset of either side. With the
  // destination always ready and the clock ratio bounded by the parent, the
  // source must be ready again within Patience of them.
  if (Patience != 0) begin : g_progress
    localparam int unsigned WaitW = $clog2(Patience + 1);

    logic             both_up;
    logic [WaitW-1:0] wait_q;

    assign both_up = src_rst_n && dst_rst_n;

    always_ff @(posedge src_clk or negedge both_up) begin
      if (!both_up) wait_q <= '0;
      else if (src_fire) wait_q <= '0;
      else if (wait_q != WaitW'(Patience)) wait_q <= wait_q + 1'b1;
    end

    always_comb begin
      if (started) begin
        a_no_wedge : assert (wait_q != WaitW'(Patience) || src_ready);
      end
    end
  end

endmodule

// ============================================================================
// Two sides with their clocks, resets and crossings
// ============================================================================

module jlb_cdc_hs_formal #(
    parameter int unsigned Width    = 2,
    parameter int unsigned Ratio    = 2,
    parameter int unsigned Patience = 0,
    parameter bit          BothWays = 1'b0
) (
    input logic a_clk,
    input logic a_rst_n,
    input logic a_valid,
    input logic a_ready,
    input logic b_clk,
    input logic b_rst_n,
    input logic b_valid,
    input logic b_ready
);

  // ==========================================================================
  // Both resets asserted at the start, then free
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge a_clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!a_rst_n && !b_rst_n);
  end

  // ==========================================================================
  // Clock ratio
  // ==========================================================================

  // For the progress check neither clock rises more than Ratio times between
  // two rising edges of the other, and both destinations are always ready.
  // Otherwise both clocks are free.
  if (Patience != 0) begin : g_ratio
    localparam int unsigned RunW = $clog2(Ratio + 2);

    logic            a_phase_q = 1'b0;
    logic            b_phase_q = 1'b0;
    logic            a_phase_seen_q = 1'b0;
    logic            b_phase_seen_q = 1'b0;
    logic [RunW-1:0] a_run_q = '0;
    logic [RunW-1:0] b_run_q = '0;

    always_ff @(posedge a_clk) a_phase_q <= !a_phase_q;
    always_ff @(posedge b_clk) b_phase_q <= !b_phase_q;

    always_ff @(posedge a_clk) begin
      b_phase_seen_q <= b_phase_q;
      if (b_phase_q != b_phase_seen_q) a_run_q <= RunW'(1);
      else if (a_run_q <= RunW'(Ratio)) a_run_q <= a_run_q + 1'b1;
    end

    always_ff @(posedge b_clk) begin
      a_phase_seen_q <= a_phase_q;
      if (a_phase_q != a_phase_seen_q) b_run_q <= RunW'(1);
      else if (b_run_q <= RunW'(Ratio)) b_run_q <= b_run_q + 1'b1;
    end

    always_comb begin
      assume (a_run_q <= RunW'(Ratio));
      assume (b_run_q <= RunW'(Ratio));
    end

    always_comb begin
      assume (a_ready && b_ready);
    end
  end

  // ==========================================================================
  // Crossings
  // ==========================================================================

  jlb_cdc_hs_formal_lane #(
      .Width   (Width),
      .Patience(Patience)
  ) u_a_to_b (
      .src_clk  (a_clk),
      .src_rst_n(a_rst_n),
      .src_valid(a_valid),
      .dst_clk  (b_clk),
      .dst_rst_n(b_rst_n),
      .dst_ready(b_ready),
      .started  (started_q)
  );

  // The crossings share only clocks and resets, and the clocks are free or
  // bounded alike both ways, so the second one proves the same rule again.
  // It is kept for runs that want both directions at once.
  if (BothWays) begin : g_back
    jlb_cdc_hs_formal_lane #(
        .Width   (Width),
        .Patience(Patience)
    ) u_b_to_a (
        .src_clk  (b_clk),
        .src_rst_n(b_rst_n),
        .src_valid(b_valid),
        .dst_clk  (a_clk),
        .dst_rst_n(a_rst_n),
        .dst_ready(a_ready),
        .started  (started_q)
    );
  end

endmodule
