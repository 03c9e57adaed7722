// ============================================================================
// tb_rst_sync.sv
// Unit testbench for the reset synchronizer and jlb_sync2
// ============================================================================

`timescale 1ns / 1ps

module tb_rst_sync;

  localparam int unsigned Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'hA;
  localparam int unsigned Pulses = 400;
  localparam int unsigned WatchdogCycles = 200000;
  localparam realtime HalfPeriod = 1.111ns;

  logic             clk;
  logic             rst_async_n;
  logic             rst_sync_n;
  logic [Width-1:0] async_in;
  logic [Width-1:0] sync_out;

  jlb_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  jlb_sync2 #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync2 (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .async_in(async_in),
      .sync_out(sync_out)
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
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned releases;
  int unsigned short_pulses;
  int unsigned edges_since_release;
  logic [Width-1:0] history[2];

  task automatic fail(input string reason);
    errors++;
    if (errors < 10) $display("%t error: %s", $realtime, reason);
  endtask

  // Assertion is immediate. At the first assertion after time zero a
  // two-state simulator may start the synchronizer output low already, so
  // jlb_sync2 sees no reset edge and takes its reset value at the first clock.
  always @(negedge rst_async_n) begin
    #1ps;
    if (rst_sync_n !== 1'b0) fail("output not asserted with the input");
    if (cycle == 0 && sync_out !== ResetValue) begin
      @(posedge clk);
      #1ps;
    end
    if (sync_out !== ResetValue) fail("jlb_sync2 not at its reset value");
  end

  // Release exactly at the second rising edge with the input high
  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      edges_since_release <= 0;
    end else begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  always @(posedge clk) begin
    #1ps;
    if (rst_async_n) begin
      if (edges_since_release < 2 && rst_sync_n !== 1'b0) fail("released early");
      if (edges_since_release >= 2 && rst_sync_n !== 1'b1) fail("not released after two edges");
      if (edges_since_release == 2) releases++;
    end
  end

  // jlb_sync2 output follows its input two edges later
  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (edges_since_release >= 5 && sync_out !== history[1]) begin
        fail($sformatf("sync_out %h, expected %h", sync_out, history[1]));
      end
    end
    history[1] <= history[0];
    history[0] <= async_in;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    errors = 0;
    cycle = 0;
    releases = 0;
    short_pulses = 0;
    async_in = '0;
    rst_async_n = 1'b1;
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    rst_async_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3ns;
    rst_async_n = 1'b1;

    fork
      begin
        forever begin
          @(negedge clk);
          async_in = Width'($urandom);
        end
      end
      begin
        for (int unsigned n = 0; n < Pulses; n++) begin
          // run, then assert anywhere in the cycle
          repeat ($urandom_range(12, 1)) @(posedge clk);
          #(1ps * $urandom_range(2200, 1));
          rst_async_n = 1'b0;
          if (n % 4 == 0) begin
            // shorter than a clock period
            #(1ps * $urandom_range(900, 100));
            short_pulses++;
          end else begin
            repeat ($urandom_range(4, 1)) @(posedge clk);
            #(1ps * $urandom_range(2200, 1));
          end
          rst_async_n = 1'b1;
        end
      end
    join_any
    disable fork;

    repeat (8) @(posedge clk);
    if (releases < Pulses / 2) fail("too few releases seen");
    if (short_pulses == 0) fail("no short pulse");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
