// ============================================================================
// jlb_mbist_log_formal.sv
// Formal harness for the saturating failing read count
// ============================================================================

module jlb_mbist_log_formal
  import jlb_pkg::*;
#(
    // Narrower than the product's 24 bits, so that a fault in the saturation
    // step is found within the run limit. At 16 bits a wrapping count was not
    // found in 300 s.
    parameter int unsigned FailReadsW = 8
) (
    input logic                             clk,
    input logic                             clear_p,
    input logic                             abort,
    input logic                             read_valid,
    input mem_fail_entry_t                  read_tag,
    input logic            [  MemDataW-1:0] read_expected,
    input logic            [  MemDataW-1:0] read_data,
    input logic            [  MemDataW-1:0] width_mask,
    input logic                             fail_remove_p,
    input logic            [FailIndexW-1:0] fail_remove_index
);

  localparam logic [FailReadsW-1:0] ReadsMax = '1;

  logic                              rst_n;
  logic            [NumMemories-1:0] fail_flags;
  logic            [ FailReadsW-1:0] fail_reads;
  logic                              fail_overflow;
  logic                              fail_valid;
  mem_fail_entry_t                   fail_head;
  logic            [ FailIndexW-1:0] fail_head_index;
  logic            [ FailCountW-1:0] fail_count;

  jlb_mbist_log #(
      .FailReadsW(FailReadsW)
  ) u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_p          (clear_p),
      .abort            (abort),
      .read_valid       (read_valid),
      .read_tag         (read_tag),
      .read_expected    (read_expected),
      .read_data        (read_data),
      .width_mask       (width_mask),
      .fail_flags       (fail_flags),
      .fail_reads       (fail_reads),
      .fail_overflow    (fail_overflow),
      .fail_remove_p    (fail_remove_p),
      .fail_remove_index(fail_remove_index),
      .fail_valid       (fail_valid),
      .fail_head        (fail_head),
      .fail_head_index  (fail_head_index),
      .fail_count       (fail_count)
  );

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Count against its previous value
  // ==========================================================================

  // A failing read is logged in the cycle after its compare unless an abort
  // falls in either cycle
  logic                  checked_q = 1'b0;
  logic [FailReadsW-1:0] reads_before_q;
  logic                  clear_before_q;
  logic                  failing_q = 1'b0;
  logic                  logged_before_q;
  logic                  failing_read;

  assign failing_read = read_valid && (((read_data ^ read_expected) & width_mask) != '0);

  always_ff @(posedge clk) begin
    checked_q       <= started_q;
    reads_before_q  <= fail_reads;
    clear_before_q  <= clear_p;
    failing_q       <= started_q && failing_read && !abort;
    logged_before_q <= failing_q && !abort;
  end

  always_comb begin
    if (checked_q && !clear_before_q) begin
      assert (fail_reads >= reads_before_q);
      assert (fail_reads <= reads_before_q + 1'b1 || reads_before_q == ReadsMax);
      if (reads_before_q == ReadsMax) begin
        assert (fail_reads == ReadsMax);
      end else if (logged_before_q) begin
        assert (fail_reads == reads_before_q + 1'b1);
      end else begin
        assert (fail_reads == reads_before_q);
      end
    end
    if (checked_q && clear_before_q) begin
      assert (fail_reads == '0);
    end
  end

endmodule
