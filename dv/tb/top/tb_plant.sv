// ============================================================================
// tb_plant.sv
// Plant gate table against the generator's kyupy responses
// ============================================================================

`timescale 1ns / 1ps

module tb_plant;

  localparam int unsigned NumChains = 512;
  localparam int unsigned NumRandom = 32;
  localparam int unsigned MaxPatterns = 16;
  localparam int unsigned MaxLen = 32;
  localparam int unsigned WatchdogCycles = 20000;

  logic                        clk;
  logic                        gclk;
  logic                        clk_en;
  logic                        scan_en;
  logic        [NumChains-1:0] scan_in;
  logic        [NumChains-1:0] scan_out;
  logic                        fault_enable;
  int unsigned                 fault_net;
  logic                        fault_value;
  logic                        fault_transition;

  logic        [   MaxLen-1:0] loaded       [MaxPatterns][  NumChains];
  logic        [   MaxLen-1:0] expected     [          2][MaxPatterns] [NumChains];
  int unsigned                 patterns;
  int unsigned                 chain_len;
  int unsigned                 errors;
  string                       casedir;
  string                       first_error;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  jlb_tb_clock_gate u_gate (
      .clk   (clk),
      .enable(clk_en),
      .gclk  (gclk)
  );

  jlb_tb_plant_gates #(
      .NumChains(NumChains),
      .NumRandom(NumRandom)
  ) u_plant (
      .clk             (clk),
      .gclk            (gclk),
      .active          (1'b1),
      .scan_en         (scan_en),
      .scan_in         (scan_in),
      .random_in       ('0),
      .scan_out        (scan_out),
      .fault_enable    (fault_enable),
      .fault_net       (fault_net),
      .fault_value     (fault_value),
      .fault_transition(fault_transition)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 10) $error("%s", reason);
  endtask

  task automatic read_check_file();
    int    fd;
    int    count;
    string path;

    path = {casedir, "/plant_check.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    count = $fscanf(fd, "%d %d %h %h", patterns, chain_len, fault_net, fault_value);
    if (count != 4 || patterns > MaxPatterns || chain_len > MaxLen)
      $fatal(1, "TEST FAILED: bad header in %s", path);
    for (int p = 0; p < patterns; p++) begin
      for (int c = 0; c < NumChains; c++) count = $fscanf(fd, "%h", loaded[p][c]);
      for (int run = 0; run < 2; run++) begin
        for (int c = 0; c < NumChains; c++) count = $fscanf(fd, "%h", expected[run][p][c]);
      end
    end
    $fclose(fd);
  endtask

  // Shift, unload and capture exactly as the domain sequencer does with a
  // divider of 2 and one settle cycle, so the clock gate is exercised.
  task automatic run_session(input int run);
    for (int p = 0; p <= patterns; p++) begin
      for (int k = 0; k < chain_len; k++) begin
        @(negedge clk);
        scan_en = 1'b1;
        clk_en  = 1'b1;
        for (int c = 0; c < NumChains; c++) begin
          scan_in[c] = (p < patterns) ? loaded[p][c][chain_len-1-k] : 1'b0;
        end
        if (p > 0) begin
          for (int c = 0; c < NumChains; c++) begin
            if (scan_out[c] !== expected[run][p-1][c][chain_len-1-k]) begin
              fail($sformatf(
                   "run %0d pattern %0d chain %0d bit %0d: got %b, kyupy %b",
                   run,
                   p - 1,
                   c,
                   chain_len - 1 - k,
                   scan_out[c],
                   expected[run][p-1][c][chain_len-1-k]
                   ));
            end
          end
        end
        @(negedge clk);
        clk_en = 1'b0;
      end
      if (p < patterns) begin
        @(negedge clk);
        scan_en = 1'b0;
        clk_en  = 1'b0;
        repeat (2) begin
          @(negedge clk);
          clk_en = 1'b1;
        end
        @(negedge clk);
        clk_en  = 1'b0;
        scan_en = 1'b1;
      end
    end
    @(negedge clk);
    clk_en = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    clk_en = 1'b0;
    scan_en = 1'b0;
    scan_in = '0;
    fault_enable = 1'b0;
    fault_transition = 1'b0;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    read_check_file();
    u_plant.load(casedir);

    run_session(0);
    fault_enable = 1'b1;
    run_session(1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches, first: %s", errors, first_error);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
