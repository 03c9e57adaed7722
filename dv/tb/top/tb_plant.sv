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
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned MaxRuns = 8;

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

  // Transition runs: launch mode, divider, settle and fault of each
  int unsigned                 tdf_runs;
  int unsigned                 tdf_shift     [MaxRuns];
  int unsigned                 tdf_divider   [MaxRuns];
  int unsigned                 tdf_settle    [MaxRuns];
  int unsigned                 tdf_patterns  [MaxRuns];
  int unsigned                 tdf_net       [MaxRuns];
  int unsigned                 tdf_direction [MaxRuns];
  logic        [   MaxLen-1:0] tdf_loaded    [MaxRuns][MaxPatterns][NumChains];
  logic        [   MaxLen-1:0] tdf_expected  [MaxRuns][2][MaxPatterns][NumChains];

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
  // Transition faults
  // ==========================================================================

  task automatic read_transition_file();
    int    fd;
    int    count;
    string path;

    path = {casedir, "/plant_tdf_check.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    count = $fscanf(fd, "%d", tdf_runs);
    if (count != 1 || tdf_runs == 0 || tdf_runs > MaxRuns)
      $fatal(1, "TEST FAILED: bad run count in %s", path);
    for (int r = 0; r < tdf_runs; r++) begin
      count = $fscanf(fd, "%d %d %d %d %h %h", tdf_shift[r], tdf_divider[r], tdf_settle[r],
                      tdf_patterns[r], tdf_net[r], tdf_direction[r]);
      if (count != 6 || tdf_patterns[r] > MaxPatterns || tdf_divider[r] == 0)
        $fatal(1, "TEST FAILED: bad header of run %0d in %s", r, path);
      for (int p = 0; p < tdf_patterns[r]; p++) begin
        for (int c = 0; c < NumChains; c++) count = $fscanf(fd, "%h", tdf_loaded[r][p][c]);
        for (int run = 0; run < 2; run++) begin
          for (int c = 0; c < NumChains; c++)
            count = $fscanf(fd, "%h", tdf_expected[r][run][p][c]);
        end
      end
      if (count != 1) $fatal(1, "TEST FAILED: %s ends inside run %0d", path, r);
    end
    $fclose(fd);
  endtask

  // One cycle: clock enable, scan enable and scan-in for the edge that ends it
  task automatic cycle_drive(input bit enable, input bit shift, input int r, input int p,
                             input int k);
    @(negedge clk);
    clk_en  = enable;
    scan_en = shift;
    for (int c = 0; c < NumChains; c++)
      scan_in[c] = (p < tdf_patterns[r] && k < chain_len) ?
          tdf_loaded[r][p][c][chain_len-1-k] : 1'b0;
  endtask

  // Unloaded bit k of the response of pattern p - 1, before shift pulse k
  task automatic unload_check(input int r, input int run, input int p, input int k);
    logic expected_bit;

    if (p == 0) return;
    for (int c = 0; c < NumChains; c++) begin
      expected_bit = tdf_expected[r][run][p-1][c][chain_len-1-k];
      if (scan_out[c] !== expected_bit)
        fail($sformatf("transition run %0d.%0d pattern %0d chain %0d bit %0d: got %b, model %b", r,
                       run, p - 1, c, chain_len - 1 - k, scan_out[c], expected_bit));
    end
  endtask

  // The session sequence of the launch mode, from the lead-in to the end of
  // the last unload
  task automatic run_transition(input int r, input int run);
    int unsigned divider;
    int unsigned settle;

    divider = tdf_divider[r];
    settle  = tdf_settle[r];
    u_plant.set_state($sformatf("%s/plant_tdf_init%0d.hex", casedir, r));
    repeat (settle > 1 ? settle : 1) cycle_drive(1'b0, 1'b1, r, 0, chain_len);
    for (int p = 0; p <= tdf_patterns[r]; p++) begin
      for (int k = 0; k < chain_len; k++) begin
        cycle_drive(1'b1, 1'b1, r, p, k);
        unload_check(r, run, p, k);
        if (k < chain_len - 1 || !tdf_shift[r])
          repeat (divider - 1) cycle_drive(1'b0, 1'b1, r, p, chain_len);
      end
      if (p < tdf_patterns[r]) begin
        if (!tdf_shift[r]) begin
          repeat (settle) cycle_drive(1'b0, 1'b0, r, p, chain_len);
          cycle_drive(1'b1, 1'b0, r, p, chain_len);
        end
        cycle_drive(1'b1, 1'b0, r, p, chain_len);
      end
      repeat (settle) cycle_drive(1'b0, 1'b1, r, p, chain_len);
    end
    repeat (4) cycle_drive(1'b0, 1'b0, r, 0, chain_len);
  endtask

  task automatic run_transitions();
    int unsigned differing;

    for (int r = 0; r < tdf_runs; r++) begin
      differing = 0;
      for (int p = 0; p < tdf_patterns[r]; p++) begin
        for (int c = 0; c < NumChains; c++)
          if (tdf_expected[r][0][p][c] != tdf_expected[r][1][p][c]) differing++;
      end
      if (differing == 0)
        fail($sformatf("transition run %0d: the model's fault changes no chain", r));
      $display("transition run %0d: %s D=%0d S=%0d %0d patterns, net %0d %s, %0d words differ",
               r, tdf_shift[r] ? "LOS" : "LOC", tdf_divider[r], tdf_settle[r], tdf_patterns[r],
               tdf_net[r], tdf_direction[r] ? "slow-to-fall" : "slow-to-rise", differing);
      fault_net        = tdf_net[r];
      fault_value      = tdf_direction[r][0];
      fault_transition = 1'b1;
      for (int run = 0; run < 2; run++) begin
        fault_enable = run == 1;
        run_transition(r, run);
      end
    end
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
    read_transition_file();
    u_plant.load(casedir);

    run_session(0);
    fault_enable = 1'b1;
    run_session(1);
    fault_enable = 1'b0;
    run_transitions();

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
