// ============================================================================
// jlb_cmp_misr_formal.sv
// Formal harness for MISR linearity
// ============================================================================

module jlb_cmp_misr_formal
  import jlb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                clear_p,
    input logic                update_p,
    input logic                window_end,
    input logic                window_reset,
    input logic [PatternW-1:0] last_pattern,
    input logic [   CompW-1:0] good_stream,
    input logic [   CompW-1:0] error_stream
);

  // ==========================================================================
  // Reset in the first cycle, then at any time
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ==========================================================================
  // Good, faulty and error-only copies under the same control
  // ==========================================================================

  fail_entry_t good_snapshot;
  fail_entry_t faulty_snapshot;
  fail_entry_t error_snapshot;

  jlb_cmp_misr u_good (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (clear_p),
      .update_p    (update_p),
      .window_end  (window_end),
      .window_reset(window_reset),
      .last_pattern(last_pattern),
      .compacted   (good_stream),
      .snapshot    (good_snapshot)
  );

  jlb_cmp_misr u_faulty (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (clear_p),
      .update_p    (update_p),
      .window_end  (window_end),
      .window_reset(window_reset),
      .last_pattern(last_pattern),
      .compacted   (good_stream ^ error_stream),
      .snapshot    (faulty_snapshot)
  );

  jlb_cmp_misr u_error (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (clear_p),
      .update_p    (update_p),
      .window_end  (window_end),
      .window_reset(window_reset),
      .last_pattern(last_pattern),
      .compacted   (error_stream),
      .snapshot    (error_snapshot)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started_q) begin
      a_misr_linear : assert ((u_good.misr_q ^ u_faulty.misr_q) == u_error.misr_q);
      a_signature_linear :
      assert ((good_snapshot.signature ^ faulty_snapshot.signature) == error_snapshot.signature);
      a_window_index_same :
      assert ((u_good.window_index_q == u_faulty.window_index_q) &&
              (u_good.window_index_q == u_error.window_index_q));
      a_snapshot_framing :
      assert ((good_snapshot.window_index == faulty_snapshot.window_index) &&
              (good_snapshot.last_pattern == faulty_snapshot.last_pattern));
    end
  end

endmodule
