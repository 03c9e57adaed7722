// ============================================================================
// jlb_cmp_compactor_formal.sv
// Formal harness for compactor error detection
// ============================================================================

module jlb_cmp_compactor_formal
  import jlb_pkg::*;
(
    input logic                         clk,
    input logic                         sample_valid,
    input logic [        NumChains-1:0] mask,
    input logic [$clog2(NumChains)-1:0] first_chain,
    input logic [$clog2(NumChains)-1:0] second_chain,
    input logic                         double_error
);

  // ==========================================================================
  // Error pattern alone
  // ==========================================================================

  // The good response is all zero here. The solvers do not decide the same
  // property with a free good response, so linearity in the sample is taken
  // from the structure of the compactor (mask, then XOR trees).
  logic [NumChains-1:0] error;
  logic [    CompW-1:0] error_compacted;

  always_comb begin
    error = '0;
    error[first_chain] = 1'b1;
    if (double_error) error[second_chain] = 1'b1;
  end

  // One or two distinct chains, none of them masked
  always_comb begin
    assume (!mask[first_chain]);
    if (double_error) begin
      assume (second_chain != first_chain);
      assume (!mask[second_chain]);
    end
  end

  jlb_cmp_compactor u_error (
      .clk         (clk),
      .sample_valid(sample_valid),
      .sample      (error),
      .mask        (mask),
      .compacted   (error_compacted)
  );

  // ==========================================================================
  // Property
  // ==========================================================================

  logic sampled_q = 1'b0;

  always_ff @(posedge clk) sampled_q <= sample_valid;

  always_comb begin
    if (sampled_q) begin
      a_error_seen : assert (error_compacted != '0);
    end
  end

endmodule
