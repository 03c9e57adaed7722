// ============================================================================
// tb_fail_fifo.sv
// Unit testbench for the fail log FIFO
// ============================================================================

`timescale 1ns / 1ps

module tb_fail_fifo;
  import jlb_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 50000;
  localparam realtime HalfPeriod = 1.111ns;

  logic                         clk;
  logic                         rst_n;
  logic                         clear_p;
  logic                         push_p;
  fail_entry_t                  push_entry;
  logic                         remove_p;
  logic        [FailIndexW-1:0] remove_index;
  logic                         head_valid;
  fail_entry_t                  head;
  logic        [FailIndexW-1:0] head_index;
  logic        [FailCountW-1:0] count;
  logic                         full;

  jlb_cmp_fail_fifo u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_p     (clear_p),
      .push_p      (push_p),
      .push_entry  (push_entry),
      .push_chain  (1'b0),
      .remove_p    (remove_p),
      .remove_index(remove_index),
      .head_valid  (head_valid),
      .head        (head),
      .head_index  (head_index),
      .count       (count),
      .full        (full)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================

  fail_entry_t                  model_entries    [$];
  logic        [FailIndexW-1:0] model_head_index;
  int unsigned                  errors;
  int unsigned                  push_and_remove;

  task automatic check(input string where);
    fail_entry_t expected_head;
    expected_head = (model_entries.size() != 0) ? model_entries[0] : '0;
    if (head_valid !== (model_entries.size() != 0) || count !== FailCountW'(model_entries.size()) ||
        full !== (model_entries.size() == FailFifoDepth) || head_index !== model_head_index ||
        head !== expected_head) begin
      errors++;
      if (errors <= 10)
        $display(
            "[%0d] %s: count %0d index %0d, expected count %0d index %0d",
            cycle,
            where,
            count,
            head_index,
            model_entries.size(),
            model_head_index
        );
    end
  endtask

  // The log takes a push and a remove of the head in one cycle. A push is
  // offered only below the depth, as the compare stage does.
  task automatic step(input logic clear, input logic push, input logic remove,
                      input logic [FailIndexW-1:0] index);
    logic removed;
    @(negedge clk);
    clear_p      = clear;
    push_p       = push && (model_entries.size() < FailFifoDepth);
    push_entry   = {$urandom(), $urandom(), $urandom(), $urandom()};
    remove_p     = remove;
    remove_index = index;
    @(posedge clk);
    #(HalfPeriod / 2);
    removed = remove && (model_entries.size() != 0) && (index == model_head_index);
    if (clear) begin
      model_entries.delete();
      model_head_index = '0;
    end else begin
      if (push_p && removed) push_and_remove++;
      if (push_p) model_entries.push_back(push_entry);
      if (removed) begin
        void'(model_entries.pop_front());
        model_head_index++;
      end
    end
    check(clear ? "clear" : "step");
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    clear_p          = 1'b0;
    push_p           = 1'b0;
    push_entry       = '0;
    remove_p         = 1'b0;
    remove_index     = '0;
    errors           = 0;
    push_and_remove  = 0;
    model_head_index = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check("reset");

    // Fill, then push and remove together at every count
    for (int n = 0; n < FailFifoDepth; n++) step(1'b0, 1'b1, 1'b0, '0);
    for (int n = 0; n < FailFifoDepth; n++) step(1'b0, 1'b0, 1'b1, model_head_index);
    for (int n = 0; n < FailFifoDepth; n++) begin
      step(1'b0, 1'b1, 1'b0, '0);
      step(1'b0, 1'b1, 1'b1, model_head_index);
    end

    // A stale or wrong index removes nothing
    step(1'b0, 1'b0, 1'b1, model_head_index - 1'b1);
    step(1'b0, 1'b1, 1'b1, model_head_index + 1'b1);

    // Clear with entries left, then random traffic
    step(1'b1, 1'b0, 1'b0, '0);
    for (int n = 0; n < Cycles; n++) begin
      step($urandom_range(199) == 0, $urandom_range(1), $urandom_range(1), ($urandom_range(9
           ) == 0) ? FailIndexW'($urandom()) : model_head_index);
    end

    if (push_and_remove == 0) begin
      errors++;
      $display("no push and remove in one cycle was applied");
    end
    $display("%0d pushes with a remove in the same cycle", push_and_remove);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
