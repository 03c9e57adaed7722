// ============================================================================
// tb_cmp_chain.sv
// Unit testbench for the compare unit chain buffer
// ============================================================================

`timescale 1ns / 1ps

module tb_cmp_chain;
  import jlb_pkg::*;

  localparam int unsigned Sessions = 60;
  localparam int unsigned WatchdogCycles = 200000;
  localparam realtime HalfPeriod = 1.111ns;

  logic                          clk;
  logic                          rst_n;
  logic                          ep_cmp_window_reset;
  logic                          ep_cmp_chain_capture;
  logic                          ep_seq_start_p;
  logic                          seq_cmp_unload_p;
  logic                          seq_cmp_window_end_p;
  logic        [   PatternW-1:0] seq_cmp_last_pattern;
  logic        [  NumChains-1:0] mask_cmp_mask;
  logic        [  NumChains-1:0] dom_scan_out;
  logic                          ep_cmp_golden_valid;
  logic        [      MisrW-1:0] ep_cmp_golden;
  logic                          cmp_ep_golden_pop_p;
  logic                          cmp_ep_compare_p;
  logic                          cmp_ep_compare_fail;
  logic                          cmp_ep_idle;
  logic        [    WindowW-1:0] cmp_ep_windows_done;
  logic        [    WindowW-1:0] cmp_ep_windows_failed;
  logic        [      MisrW-1:0] cmp_ep_snapshot;
  logic                          cmp_ep_fail_valid;
  fail_entry_t                   cmp_ep_fail_head;
  logic        [ FailIndexW-1:0] cmp_ep_fail_head_index;
  logic        [ FailCountW-1:0] cmp_ep_fail_count;
  logic                          cmp_ep_fail_overflow;
  logic                          ep_cmp_fail_remove_p;
  logic        [ FailIndexW-1:0] ep_cmp_fail_remove_index;
  logic                          cmp_ep_fail_head_chain;
  logic        [  NumChains-1:0] cmp_ep_chain_head;
  logic        [ChainCountW-1:0] cmp_ep_chain_count;
  logic        [ChainCountW-1:0] cmp_seq_chain_count;

  jlb_cmp u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ep_cmp_window_reset     (ep_cmp_window_reset),
      .ep_cmp_chain_capture    (ep_cmp_chain_capture),
      .ep_seq_start_p          (ep_seq_start_p),
      .ep_seq_abort            (1'b0),
      .seq_cmp_unload_p        (seq_cmp_unload_p),
      .seq_cmp_window_end_p    (seq_cmp_window_end_p),
      .seq_cmp_last_pattern    (seq_cmp_last_pattern),
      .mask_cmp_mask           (mask_cmp_mask),
      .dom_scan_out            (dom_scan_out),
      .ep_cmp_golden_valid     (ep_cmp_golden_valid),
      .ep_cmp_golden           (ep_cmp_golden),
      .cmp_ep_golden_pop_p     (cmp_ep_golden_pop_p),
      .cmp_ep_compare_p        (cmp_ep_compare_p),
      .cmp_ep_compare_fail     (cmp_ep_compare_fail),
      .cmp_ep_idle             (cmp_ep_idle),
      .cmp_ep_windows_done     (cmp_ep_windows_done),
      .cmp_ep_windows_failed   (cmp_ep_windows_failed),
      .cmp_ep_snapshot         (cmp_ep_snapshot),
      .cmp_ep_fail_valid       (cmp_ep_fail_valid),
      .cmp_ep_fail_head        (cmp_ep_fail_head),
      .cmp_ep_fail_head_index  (cmp_ep_fail_head_index),
      .cmp_ep_fail_count       (cmp_ep_fail_count),
      .cmp_ep_fail_overflow    (cmp_ep_fail_overflow),
      .ep_cmp_fail_remove_p    (ep_cmp_fail_remove_p),
      .ep_cmp_fail_remove_index(ep_cmp_fail_remove_index),
      .cmp_ep_fail_head_chain  (cmp_ep_fail_head_chain),
      .cmp_ep_chain_head       (cmp_ep_chain_head),
      .cmp_ep_chain_count      (cmp_ep_chain_count),
      .cmp_seq_chain_count     (cmp_seq_chain_count)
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

  typedef struct {
    logic                 chain;
    logic [NumChains-1:0] vector;
  } model_entry_t;

  model_entry_t                  model_entries    [$];
  logic         [ NumChains-1:0] window_vectors   [$];
  logic         [FailIndexW-1:0] model_head_index;
  logic                          model_overflow;
  logic                          session_chain;
  int unsigned                   windows_ended;
  int unsigned                   windows_popped;
  int unsigned                   errors;
  int unsigned                   push_and_remove;
  int unsigned                   chain_pushes;
  int unsigned                   full_waits;

  function automatic logic [NumChains-1:0] random_bits();
    logic [NumChains-1:0] bits;
    for (int w = 0; w < NumChains / 32; w++) bits[w*32+:32] = $urandom();
    return bits;
  endfunction

  function automatic int unsigned model_chain_count();
    int unsigned count = 0;
    foreach (model_entries[i]) if (model_entries[i].chain) count++;
    return count;
  endfunction

  task automatic report(input string message);
    errors++;
    if (errors <= 10) $display("[%0d] %s", cycle, message);
  endtask

  task automatic check(input string where);
    logic        [NumChains-1:0] expected_vector;
    logic                        expected_flag;
    int unsigned                 expected_chains;
    expected_chains = model_chain_count();
    expected_flag   = (model_entries.size() != 0) && model_entries[0].chain;
    expected_vector = '0;
    foreach (model_entries[i]) begin
      if (model_entries[i].chain) begin
        expected_vector = model_entries[i].vector;
        break;
      end
    end

    if (cmp_ep_fail_count !== FailCountW'(model_entries.size()) ||
        cmp_ep_fail_valid !== (model_entries.size() != 0) ||
        cmp_ep_fail_head_index !== model_head_index || cmp_ep_fail_overflow !== model_overflow)
      report($sformatf("%s: fail log count %0d index %0d, expected count %0d index %0d", where,
                       cmp_ep_fail_count, cmp_ep_fail_head_index, model_entries.size(),
                       model_head_index));
    if (cmp_ep_chain_count !== ChainCountW'(expected_chains) ||
        cmp_seq_chain_count !== cmp_ep_chain_count || expected_chains > ChainBufDepth)
      report($sformatf("%s: chain count %0d and %0d, expected %0d", where, cmp_ep_chain_count,
                       cmp_seq_chain_count, expected_chains));
    if (cmp_ep_fail_head_chain !== expected_flag)
      report($sformatf("%s: head chain flag %0b, expected %0b", where, cmp_ep_fail_head_chain,
                       expected_flag));
    if (cmp_ep_chain_head !== expected_vector)
      report($sformatf("%s: chain head vector differs from the window parity", where));
  endtask

  // Inputs are taken before the edge and the outputs a quarter period after
  // it. A failing pop is known from cmp_ep_compare_fail, which is valid in
  // the cycle after the pop, when the push has already been made.
  always @(posedge clk) begin
    logic                  start;
    logic                  capture;
    logic                  pop;
    logic                  remove;
    logic [FailIndexW-1:0] index;
    logic                  removed;
    logic                  push;
    logic [ NumChains-1:0] vector;
    start   = ep_seq_start_p;
    capture = ep_cmp_chain_capture;
    pop     = cmp_ep_golden_pop_p;
    remove  = ep_cmp_fail_remove_p;
    index   = ep_cmp_fail_remove_index;

    if (rst_n) begin
      if (pop && session_chain && (model_chain_count() >= ChainBufDepth))
        report("window compared with the chain buffer full");
      if (session_chain && (model_chain_count() >= ChainBufDepth) && ep_cmp_golden_valid &&
          (windows_ended > windows_popped))
        full_waits++;

      #(HalfPeriod / 2);

      if (start) begin
        model_entries.delete();
        window_vectors.delete();
        model_head_index = '0;
        model_overflow   = 1'b0;
        session_chain    = capture;
        windows_ended    = 0;
        windows_popped   = 0;
        check("start");
      end else begin
        if (cmp_ep_compare_p !== pop) report("compare result not one cycle after the pop");

        push   = 1'b0;
        vector = '0;
        if (pop) begin
          windows_popped++;
          if (window_vectors.size() == 0) report("pop without a window end");
          else vector = window_vectors.pop_front();
          if (cmp_ep_compare_fail === 1'b1) begin
            if (model_overflow) push = 1'b0;
            else if (model_entries.size() >= FailFifoDepth) model_overflow = 1'b1;
            else push = 1'b1;
          end
        end

        removed = remove && (model_entries.size() != 0) && (index == model_head_index);
        if (push && session_chain) chain_pushes++;
        if (push && session_chain && removed) push_and_remove++;
        if (removed) begin
          void'(model_entries.pop_front());
          model_head_index++;
        end
        if (push)
          model_entries.push_back('{chain: session_chain, vector: session_chain ? vector : '0});
        check(push ? (removed ? "push and remove" : "push") : (removed ? "remove" : "step"));
      end
    end
  end

  // ==========================================================================
  // Fail removes
  // ==========================================================================

  // Removes come most often in pop cycles, to meet the chain push of a
  // failing compare. They stay off around a START.
  logic hold_remove;

  always @(negedge clk) begin
    int unsigned odds;
    ep_cmp_fail_remove_p     = 1'b0;
    ep_cmp_fail_remove_index = model_head_index;
    if (rst_n && !hold_remove) begin
      if (cmp_ep_golden_pop_p) odds = 2;
      else if (ep_cmp_golden_valid) odds = 4;
      else odds = 10;
      ep_cmp_fail_remove_p = ($urandom_range(odds - 1) == 0);
      if ($urandom_range(11) == 0) ep_cmp_fail_remove_index = FailIndexW'($urandom());
    end
  end

  // ==========================================================================
  // Unload slots
  // ==========================================================================

  logic [NumChains-1:0] next_mask;
  logic [NumChains-1:0] window_parity;

  // The mask of a slot is driven in the cycle after it, with the sample
  task automatic drive_cycle(input logic unload, input logic window_end);
    logic [NumChains-1:0] mask;
    @(negedge clk);
    mask_cmp_mask        = next_mask;
    seq_cmp_unload_p     = unload;
    seq_cmp_window_end_p = unload && window_end;
    dom_scan_out         = random_bits();
    case ($urandom_range(3))
      0:       mask = '0;
      1:       mask = random_bits();
      default: mask = random_bits() & random_bits() & random_bits();
    endcase
    next_mask = mask;
    if (unload) begin
      window_parity = window_parity ^ (dom_scan_out & ~mask);
      if (window_end) begin
        seq_cmp_last_pattern = PatternW'($urandom());
        window_vectors.push_back(window_parity);
        window_parity = '0;
        windows_ended++;
      end
    end
  endtask

  // A window ends only when every older window has been compared, as the
  // sequencer holds the window-ending phase. Two idle cycles follow the end.
  task automatic run_windows(input int unsigned windows);
    int unsigned length;
    window_parity = '0;
    for (int w = 0; w < windows; w++) begin
      length = $urandom_range(1, 6);
      for (int s = 1; s < length; s++) begin
        drive_cycle(1'b1, 1'b0);
        repeat ($urandom_range(0, 2)) drive_cycle(1'b0, 1'b0);
      end
      while (windows_ended != windows_popped) drive_cycle(1'b0, 1'b0);
      drive_cycle(1'b1, 1'b1);
      repeat ($urandom_range(2, 4)) drive_cycle(1'b0, 1'b0);
    end
    drive_cycle(1'b0, 1'b0);
  endtask

  // ==========================================================================
  // Golden entries
  // ==========================================================================

  // Some goldens are copied from the snapshot output after the window end,
  // so that windows pass as well. Every golden is held until its pop.
  task automatic run_golden(input int unsigned windows);
    for (int k = 0; k < windows; k++) begin
      repeat ($urandom_range(0, 10)) @(negedge clk);
      if ($urandom_range(3) == 0) begin
        while (windows_ended <= k) @(negedge clk);
        repeat (3) @(negedge clk);
        ep_cmp_golden = cmp_ep_snapshot;
      end else begin
        ep_cmp_golden = {$urandom(), $urandom()};
      end
      ep_cmp_golden_valid = 1'b1;
      while (windows_popped <= k) @(negedge clk);
      ep_cmp_golden_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int unsigned windows;
    rst_n                = 1'b0;
    ep_cmp_window_reset  = 1'b0;
    ep_cmp_chain_capture = 1'b0;
    ep_seq_start_p       = 1'b0;
    seq_cmp_unload_p     = 1'b0;
    seq_cmp_window_end_p = 1'b0;
    seq_cmp_last_pattern = '0;
    mask_cmp_mask        = '0;
    dom_scan_out         = '0;
    ep_cmp_golden_valid  = 1'b0;
    ep_cmp_golden        = '0;
    next_mask            = '0;
    hold_remove          = 1'b1;
    model_head_index     = '0;
    model_overflow       = 1'b0;
    session_chain        = 1'b0;
    windows_ended        = 0;
    windows_popped       = 0;
    errors               = 0;
    push_and_remove      = 0;
    chain_pushes         = 0;
    full_waits           = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    hold_remove = 1'b0;

    for (int session = 0; session < Sessions; session++) begin
      windows = $urandom_range(3, 14);

      // Start, with entries of the last session often left in place
      repeat ($urandom_range(0, 6)) @(negedge clk);
      while (!cmp_ep_idle) @(negedge clk);
      hold_remove = 1'b1;
      @(negedge clk);
      ep_seq_start_p       = 1'b1;
      ep_cmp_chain_capture = ($urandom_range(4) != 0);
      ep_cmp_window_reset  = 1'($urandom_range(1));
      @(negedge clk);
      ep_seq_start_p = 1'b0;
      @(negedge clk);
      hold_remove = 1'b0;

      // The unit takes the setting at START only
      ep_cmp_chain_capture = 1'($urandom_range(1));

      fork
        run_windows(windows);
        run_golden(windows);
      join
    end

    repeat (10) @(negedge clk);
    $display("%0d chain pushes, %0d with a remove in the same cycle, %0d cycles waiting for room",
             chain_pushes, push_and_remove, full_waits);
    if (push_and_remove == 0) report("no chain push met a remove in the same cycle");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
