// ============================================================================
// jlb_cdc_hs_formal.sv
// Formal harness for the handshake clock crossing
// ============================================================================

module jlb_cdc_hs_formal #(
    parameter int unsigned Width = 3
) (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_valid,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_ready
);

  // ==========================================================================
  // Both resets asserted at the start, then free
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge src_clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!src_rst_n && !dst_rst_n);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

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
  // notes the number of every word it captures. A source reset clears the
  // note, because the numbers before it may repeat after a lost request.
  // The note is also cleared at the first destination edge that sees a newer
  // request, so numbers that wrap over lost requests never match it. A
  // repeated capture of the latest request always finds the note.
  logic             src_fire;
  logic             dst_capture;
  logic             fired_q = 1'b0;
  logic             captured_valid_q;
  logic [Width-1:0] captured_number_q;
  logic             src_reset_seen_q;
  logic             dst_reset_seen_q;
  logic             drop_seen_q = 1'b0;
  logic             open_request;
  logic             reset_since_fire;
  logic [Width-1:0] latest_number;

  assign src_fire         = src_valid && src_ready;
  assign dst_capture      = u_cdc.dst_capture;
  assign latest_number    = request_number - 1'b1;
  assign open_request     = fired_q && !(captured_valid_q && (captured_number_q == latest_number));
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

  always_comb begin
    if (started_q) begin
      // only the latest request is captured, once, with its own data. A source
      // reset may take the edge of a fire, which then counts here but is lost
      // to the source, so these apply until the next source reset.
      if (!src_reset_seen_q) begin
        a_capture_once : assert (!dst_capture || open_request);
        a_capture_data : assert (!dst_capture || (u_cdc.src_dst_data_q == latest_number));

        // the bundled data holds from the request until its capture
        a_data_stable : assert (!open_request || (u_cdc.src_dst_data_q == latest_number));
      end

      // the source register never changes while the destination may sample it
      a_source_quiet_under_capture : assert (!src_fire || !dst_capture);

      // no new request before the last one was captured, unless a reset of
      // either side or a drop came in between
      a_no_overwrite : assert (!src_fire || !open_request || reset_since_fire);
    end
  end

endmodule
