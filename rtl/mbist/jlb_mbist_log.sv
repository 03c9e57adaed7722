// ============================================================================
// jlb_mbist_log.sv
// Read compare, fail flags, fail count and fail log
// ============================================================================

module jlb_mbist_log
  import jlb_pkg::*;
#(
    parameter int unsigned FailReadsW = MemFailReadsW
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear_p,
    input  logic                              abort,
    input  logic                              read_valid,
    input  mem_fail_entry_t                   read_tag,
    input  logic            [   MemDataW-1:0] read_expected,
    input  logic            [   MemDataW-1:0] read_data,
    input  logic            [   MemDataW-1:0] width_mask,
    output logic            [NumMemories-1:0] fail_flags,
    output logic            [ FailReadsW-1:0] fail_reads,
    output logic                              fail_overflow,
    input  logic                              fail_remove_p,
    input  logic            [ FailIndexW-1:0] fail_remove_index,
    output logic                              fail_valid,
    output mem_fail_entry_t                   fail_head,
    output logic            [ FailIndexW-1:0] fail_head_index,
    output logic            [ FailCountW-1:0] fail_count
);

  localparam logic [FailReadsW-1:0] ReadsMax = '1;

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  logic                           compare_valid_q;
  logic                           compare_fail_q;
  mem_fail_entry_t                compare_entry_q;
  logic            [MemDataW-1:0] fail_bits;

  assign fail_bits = (read_data ^ read_expected) & width_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      compare_fail_q  <= 1'b0;
    end else if (abort) begin
      compare_valid_q <= 1'b0;
      compare_fail_q  <= 1'b0;
    end else begin
      compare_valid_q <= read_valid;
      compare_fail_q  <= read_valid && (fail_bits != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      compare_entry_q           <= read_tag;
      compare_entry_q.fail_bits <= fail_bits;
    end
  end

  // ==========================================================================
  // Fail flags and saturating count
  // ==========================================================================

  logic                   fail_read;
  logic [NumMemories-1:0] flags_q;
  logic [ FailReadsW-1:0] reads_q;
  logic                   overflow_q;
  logic                   fail_push;
  logic                   fail_full;

  // Reads in flight at an abort are dropped before they reach the log
  assign fail_read = compare_valid_q && compare_fail_q && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else if (clear_p) begin
      flags_q <= '0;
    end else if (fail_read) begin
      flags_q[compare_entry_q.memory] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (clear_p) begin
      reads_q <= '0;
    end else if (fail_read && (reads_q != ReadsMax)) begin
      reads_q <= reads_q + 1'b1;
    end
  end

  // ==========================================================================
  // Fail log
  // ==========================================================================

  // The first failing read that finds the log full sets overflow, and nothing
  // is pushed after it, so the log keeps the first failing reads unbroken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (clear_p) begin
      overflow_q <= 1'b0;
    end else if (fail_read && fail_full) begin
      overflow_q <= 1'b1;
    end
  end

  assign fail_push = fail_read && !overflow_q && !fail_full;

  jlb_mbist_fail_fifo u_fail_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (clear_p),
      .push_p      (fail_push),
      .push_entry  (compare_entry_q),
      .remove_p    (fail_remove_p),
      .remove_index(fail_remove_index),
      .head_valid  (fail_valid),
      .head        (fail_head),
      .head_index  (fail_head_index),
      .count       (fail_count),
      .full        (fail_full)
  );

  assign fail_flags    = flags_q;
  assign fail_reads    = reads_q;
  assign fail_overflow = overflow_q;

endmodule
