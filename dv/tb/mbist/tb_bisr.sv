// ============================================================================
// tb_bisr.sv
// Unit testbench for the repair chain controller
// ============================================================================

`timescale 1ns / 1ps

module tb_bisr;
  import jlb_pkg::*;

  localparam realtime HalfPeriod = 1.111ns;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned ChainMax = RepairLenMax + 8;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  logic [RepairLenMax-1:0] image;
  logic [  RepairLenW-1:0] len_m1;
  logic                    clear_p;
  logic                    start_p;
  logic                    abort;
  logic                    busy;
  logic                    done_p;
  logic                    mismatch;
  logic                    updated;
  logic [  RepairLenW-1:0] first_mismatch;
  logic                    shift;
  logic                    si;
  logic                    update;
  logic                    so;

  jlb_bisr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ep_bisr_image         (image),
      .ep_bisr_len_m1        (len_m1),
      .ep_bisr_clear_p       (clear_p),
      .ep_bisr_start_p       (start_p),
      .ep_bisr_abort         (abort),
      .bisr_ep_busy          (busy),
      .bisr_ep_done_p        (done_p),
      .bisr_ep_mismatch      (mismatch),
      .bisr_ep_updated       (updated),
      .bisr_ep_first_mismatch(first_mismatch),
      .dom_rep_shift         (shift),
      .dom_rep_si            (si),
      .dom_rep_update        (update),
      .dom_rep_so            (so)
  );

  // ==========================================================================
  // Clock, cycle count and errors
  // ==========================================================================

  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // ==========================================================================
  // Repair chain model
  // ==========================================================================

  // Stage 0 drives the serial output. A stuck stage holds its value and a
  // cut chain shows a constant output.
  bit          stage       [ChainMax];
  bit          held        [ChainMax];
  int unsigned chain_len;
  int          stuck_stage;
  bit          stuck_value;
  bit          cut;
  bit          shift_seen;
  bit          si_seen;
  bit          update_seen;

  assign so = cut ? 1'b0 : stage[0];

  always @(negedge clk) begin
    shift_seen  = shift;
    si_seen     = si;
    update_seen = update;
  end

  // The next chain state is built first, so every stage is written once
  always @(posedge clk) begin
    bit next[ChainMax];
    if (update_seen) begin
      for (int i = 0; i < ChainMax; i++) held[i] <= stage[i];
    end
    for (int i = 0; i < ChainMax; i++) begin
      if (!shift_seen) begin
        next[i] = stage[i];
      end else if (i + 1 < int'(chain_len)) begin
        next[i] = stage[i+1];
      end else if (i + 1 == int'(chain_len)) begin
        next[i] = si_seen;
      end else begin
        next[i] = 1'b0;
      end
    end
    if (stuck_stage >= 0) next[stuck_stage] = stuck_value;
    for (int i = 0; i < ChainMax; i++) stage[i] <= next[i];
  end

  // ==========================================================================
  // Run and checks
  // ==========================================================================

  // Runs one repair and checks the port sequence and results against the
  // rules of the repair chain. Stage n-1 takes the serial input, so for stage
  // i to hold bit i after the first pass, bit k goes in at shift cycle k and
  // comes back at shift cycle k of the second pass. `abort_at` counts cycles from the start pulse,
  // and a negative value runs to the end.
  task automatic run_and_check(input int n, input int abort_at, input bit immediate = 1'b0);
    /*verilator no_inline_task*/
    int unsigned shifts;
    int unsigned last_shift;
    int unsigned start_cycle;
    int          first_wrong;
    int          updates;
    int          dones;
    int          update_cycle;
    bit          aborted;
    bit          ended;
    len_m1 = RepairLenW'(n - 1);
    // An immediate run clears and starts in the current cycle
    if (!immediate) begin
      @(negedge clk);
      clear_p = 1'b1;
      @(negedge clk);
      clear_p = 1'b0;
      @(negedge clk);
    end else begin
      clear_p = 1'b1;
    end
    start_p = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start_p = 1'b0;
    clear_p = 1'b0;
    shifts = 0;
    last_shift = 0;
    first_wrong = -1;
    updates = 0;
    dones = 0;
    update_cycle = 0;
    aborted = 0;
    ended = 0;
    while (!ended) begin
      int off;
      off = int'(cycle - start_cycle);
      if (abort_at >= 0 && off == abort_at) begin
        abort   = 1'b1;
        aborted = 1'b1;
      end else if (aborted) begin
        abort = 1'b0;
      end
      if (aborted && off > abort_at) begin
        if (shift || si || update || busy || done_p) fail("chain outputs or busy after abort");
      end
      if (shift) begin
        int k;
        if (shifts > 0 && last_shift != cycle - 1) fail("shift cycles not consecutive");
        k = int'(shifts) % n;
        if (si != image[k]) fail($sformatf("serial input wrong in shift %0d", shifts));
        if (shifts >= n && first_wrong < 0 && so != image[k]) first_wrong = k;
        shifts++;
        last_shift = cycle;
      end
      if (update) begin
        updates++;
        update_cycle = cycle;
      end
      if (done_p) dones++;
      if (off > 3 && !busy && !shift && !update) ended = 1;
      if (off > 4 * RepairLenMax) begin
        fail("run did not end");
        ended = 1;
      end
      @(negedge clk);
    end
    repeat (4) begin
      if (update) updates++;
      @(negedge clk);
    end
    abort = 1'b0;
    if (aborted) begin
      if (updates != 0) fail("update after abort");
      if (dones != 0) fail("done after abort");
    end else begin
      if (shifts != 2 * n) fail($sformatf("%0d shift cycles, expected %0d", shifts, 2 * n));
      if (dones != 1) fail("done not given once");
      if (mismatch != (first_wrong >= 0)) fail("mismatch flag wrong");
      if (first_wrong >= 0 && first_mismatch != RepairLenW'(first_wrong)) begin
        fail($sformatf("first mismatch %0d, expected %0d", first_mismatch, first_wrong));
      end
      if (first_wrong >= 0) begin
        if (updates != 0 || updated) fail("update after a mismatch");
      end else begin
        if (updates != 1 || !updated) fail("no update after a matching readback");
        if (update_cycle != last_shift + 3) fail("update not three cycles after the last shift");
      end
      $display("n %0d, chain %0d, stuck %0d, cut %0d: %s", n, chain_len, stuck_stage, cut,
               (first_wrong >= 0) ? $sformatf("mismatch at %0d", first_wrong) : "updated");
    end
  endtask

  // A good chain of length n holds the image after a matching run
  task automatic check_loaded(input int n);
    /*verilator no_inline_task*/
    for (int i = 0; i < n; i++) begin
      if (held[i] != image[i]) begin
        fail($sformatf("update stage %0d not loaded", i));
        break;
      end
    end
  endtask

  task automatic set_chain(input int length, input int stuck, input bit value, input bit broken);
    /*verilator no_inline_task*/
    chain_len   = length;
    stuck_stage = stuck;
    stuck_value = value;
    cut         = broken;
  endtask

  task automatic random_image();
    /*verilator no_inline_task*/
    for (int w = 0; w < RepairLenMax / 32; w++) image[32*w+:32] = $urandom();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string scenario;
  int    pass_lengths[] = '{1, 2, 7, 37, 300, 512};
  int    reset_cycles[] = '{4, 30, 52};
  int    abort_cycles[] = '{1, 2, 5, 30, 31, 32, 33, 50, 62, 63, 64};

  initial begin
    int seed;
    errors = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "pass";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n   = 1'b0;
    image   = '0;
    len_m1  = '0;
    clear_p = 1'b0;
    start_p = 1'b0;
    abort   = 1'b0;
    set_chain(8, -1, 0, 0);
    for (int i = 0; i < ChainMax; i++) stage[i] = $urandom_range(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    case (scenario)
      "pass": begin
        foreach (pass_lengths[i]) begin
          int n;
          n = pass_lengths[i];
          random_image();
          set_chain(n, -1, 0, 0);
          run_and_check(n, -1);
          check_loaded(n);
        end
      end
      "mismatch": begin
        // Stuck stages against an image bit of the other value
        random_image();
        image[10] = 1'b1;
        set_chain(40, 10, 1'b0, 0);
        run_and_check(40, -1);
        image[0] = 1'b0;
        set_chain(512, 0, 1'b1, 0);
        run_and_check(512, -1);
        random_image();
        image[99] = 1'b0;
        set_chain(100, 99, 1'b1, 0);
        run_and_check(100, -1);
      end
      "length": begin
        for (int i = 0; i < 4; i++) begin
          int n;
          n = $urandom_range(2, 200);
          random_image();
          set_chain(n + ((i % 2) ? 1 : -1), -1, 0, 0);
          run_and_check(n, -1);
          if (!mismatch) fail("wrong chain length not detected");
        end
      end
      "broken": begin
        random_image();
        image[0] = 1'b1;
        set_chain(64, -1, 0, 1);
        run_and_check(64, -1);
        if (!mismatch) fail("cut chain not detected");
        set_chain(64, -1, 0, 0);
        run_and_check(64, -1);
        check_loaded(64);
      end
      "abort": begin
        // In the load, each pass and its turn, the last shift and the tail, up
        // to the cycle before the update of a 30-bit chain
        foreach (abort_cycles[i]) begin
          random_image();
          set_chain(30, -1, 0, 0);
          run_and_check(30, abort_cycles[i]);
          run_and_check(30, -1);
          check_loaded(30);
        end
      end
      "reset": begin
        // Reset in each pass and in the tail, then a run started in the
        // first cycle after the release
        foreach (reset_cycles[i]) begin
          random_image();
          set_chain(24, -1, 0, 0);
          len_m1 = RepairLenW'(23);
          @(negedge clk);
          start_p = 1'b1;
          @(negedge clk);
          start_p = 1'b0;
          repeat (reset_cycles[i] - 1) @(negedge clk);
          if (!busy) fail("session not active at the reset");
          rst_n = 1'b0;
          #(HalfPeriod / 4);
          if (shift || si || update || busy || done_p || mismatch || updated) begin
            fail("outputs not at reset values during reset");
          end
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          run_and_check(24, -1, 1'b1);
          check_loaded(24);
        end
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
