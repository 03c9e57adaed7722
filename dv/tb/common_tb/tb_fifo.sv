// ============================================================================
// tb_fifo.sv
// Unit testbench for the flop FIFO
// ============================================================================

`timescale 1ns / 1ps

module tb_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 5;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned WatchdogCycles = 100000;
  localparam realtime HalfPeriod = 1.111ns;

  logic              clk;
  logic              rst_n;
  logic              push_valid;
  logic              push_ready;
  logic [ Width-1:0] push_data;
  logic              pop_valid;
  logic              pop_ready;
  logic [ Width-1:0] pop_data;
  logic [CountW-1:0] count;

  jlb_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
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
  // Reference and checks
  // ==========================================================================

  logic [Width-1:0] expected[$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned empty_cycles;
  int unsigned refused_full;
  int unsigned both_when_full;
  int unsigned resets_mid_traffic;
  int unsigned first_cycle_pushes;
  logic [Width-1:0] next_data;
  logic [Width-1:0] popped;

  task automatic fail(input string reason);
    errors++;
    if (errors < 10) $display("%t error: %s", $realtime, reason);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (push_ready != (expected.size() < Depth)) fail("push_ready differs from the reference");
      if (pop_valid != (expected.size() != 0)) fail("pop_valid differs from the reference");
      if (int'(count) != expected.size()) fail("count differs from the reference");
      if (expected.size() == Depth) full_cycles++;
      if (expected.size() == 0) empty_cycles++;
      if (expected.size() == Depth && push_valid && !push_ready) refused_full++;
      if (expected.size() == Depth && push_valid && pop_ready) both_when_full++;
      if (pop_valid && pop_ready) begin
        popped = expected.pop_front();
        pops++;
        if (pop_data !== popped) fail($sformatf("popped %h, expected %h", pop_data, popped));
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
        pushes++;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned push_percent;
  int unsigned pop_percent;

  task automatic drive_cycle();
    @(negedge clk);
    push_valid = ($urandom_range(99) < push_percent);
    pop_ready  = ($urandom_range(99) < pop_percent);
    if (push_valid) begin
      push_data = next_data;
    end
  endtask

  always @(posedge clk) begin
    if (push_valid && push_ready && rst_n) next_data <= next_data + 1'b1;
  end

  // Reset asserted between clock edges, released on a falling edge
  task automatic reset_mid_traffic();
    #($urandom_range(2000) * 1ps);
    rst_n = 1'b0;
    expected.delete();
    resets_mid_traffic++;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    rst_n = 1'b1;
    // first cycle after the release
    push_valid = 1'b1;
    push_data = next_data;
    pop_ready = 1'b0;
    @(posedge clk);
    if (!push_ready) fail("push refused in the first cycle after reset");
    else first_cycle_pushes++;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_data = '0;
    rst_n = 1'b1;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    push_percent = 50;
    pop_percent = 50;
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < Cycles; n++) begin
      // traffic mixes, changed every 500 cycles
      if (n % 500 == 0) begin
        unique case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = $urandom_range(100);
            pop_percent  = $urandom_range(100);
          end
        endcase
      end
      if (n % 3001 == 1500) begin
        reset_mid_traffic();
      end else begin
        drive_cycle();
      end
    end

    // drain
    @(negedge clk);
    push_valid = 1'b0;
    pop_ready  = 1'b1;
    repeat (Depth + 2) @(negedge clk);

    if (expected.size() != 0) fail("entries left after draining");
    if (full_cycles == 0) fail("never full");
    if (empty_cycles == 0) fail("never empty");
    if (refused_full == 0) fail("no push refused while full");
    if (both_when_full == 0) fail("no push and pop while full");
    if (resets_mid_traffic < 5) fail("too few resets in traffic");
    $display("pushes %0d pops %0d full %0d empty %0d resets %0d", pushes, pops, full_cycles,
             empty_cycles, resets_mid_traffic);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
