// ============================================================================
// tb_mbist.sv
// Unit testbench for the March engine
// ============================================================================

`timescale 1ns / 1ps

module tb_mbist
  import jlb_pkg::*;
#(
    parameter int unsigned ReadsW = MemFailReadsW
);

  localparam realtime HalfPeriod = 1.111ns;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned MemWords = 1 << MemAddrW;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                 clk;
  logic                                 rst_n;
  mem_setup_t                           setup;
  logic            [   NumMemories-1:0] mem_enable;
  logic            [NumBackgrounds-1:0] bg_enable;
  logic                                 clear_p;
  logic                                 start_p;
  logic                                 abort;
  logic                                 busy;
  logic                                 done_p;
  logic            [   NumMemories-1:0] fail_flags;
  logic            [        ReadsW-1:0] fail_reads;
  logic                                 fail_valid;
  mem_fail_entry_t                      fail_head;
  logic            [    FailIndexW-1:0] fail_head_index;
  logic            [    FailCountW-1:0] fail_count;
  logic                                 fail_overflow;
  logic                                 remove_p;
  logic            [    FailIndexW-1:0] remove_index;
  logic                                 test_en;
  logic            [       MemIdxW-1:0] sel;
  logic            [      MemAddrW-1:0] addr;
  logic                                 we;
  logic                                 re;
  logic            [      MemDataW-1:0] wdata;
  logic            [      MemDataW-1:0] rdata;

  jlb_mbist #(
      .FailReadsW(ReadsW)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ep_mbist_setup            (setup),
      .ep_mbist_mem_enable       (mem_enable),
      .ep_mbist_bg_enable        (bg_enable),
      .ep_mbist_clear_p          (clear_p),
      .ep_mbist_start_p          (start_p),
      .ep_mbist_abort            (abort),
      .mbist_ep_busy             (busy),
      .mbist_ep_done_p           (done_p),
      .mbist_ep_fail_flags       (fail_flags),
      .mbist_ep_fail_reads       (fail_reads),
      .mbist_ep_fail_valid       (fail_valid),
      .mbist_ep_fail_head        (fail_head),
      .mbist_ep_fail_head_index  (fail_head_index),
      .mbist_ep_fail_count       (fail_count),
      .mbist_ep_fail_overflow    (fail_overflow),
      .ep_mbist_fail_remove_p    (remove_p),
      .ep_mbist_fail_remove_index(remove_index),
      .dom_mem_test_en           (test_en),
      .dom_mem_sel               (sel),
      .dom_mem_addr              (addr),
      .dom_mem_we                (we),
      .dom_mem_re                (re),
      .dom_mem_wdata             (wdata),
      .dom_mem_rdata             (rdata)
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
  // Collar and memory model
  // ==========================================================================

  // Each memory has one optional stuck-at fault: bits of fault_mask read as
  // fault_value at one address, or at every address when fault_all is set.
  bit          [MemDataW-1:0] store      [ NumMemories] [MemWords];
  bit                         fault_on   [ NumMemories];
  bit                         fault_all  [ NumMemories];
  int unsigned                fault_addr [ NumMemories];
  bit          [MemDataW-1:0] fault_mask [ NumMemories];
  bit          [MemDataW-1:0] fault_value[ NumMemories];
  bit          [MemDataW-1:0] read_due   [ReadLatMax+1];
  bit                         read_pend  [ReadLatMax+1];

  function automatic bit [MemDataW-1:0] cell_read(input int m, input int a,
                                                  input bit [MemDataW-1:0] value);
    bit [MemDataW-1:0] result;
    result = value;
    if (fault_on[m] && (fault_all[m] || (fault_addr[m] == a))) begin
      result = (result & ~fault_mask[m]) | (fault_value[m] & fault_mask[m]);
    end
    return result;
  endfunction

  function automatic int latency_of(input int m);
    return int'(setup.mems[m].read_latency_m1) + 1;
  endfunction

  // Ports are sampled and driven in the middle of a cycle. Read data is
  // presented in the cycle its latency gives and is random otherwise, so
  // the engine must ignore it there.
  always @(negedge clk) begin
    for (int d = 0; d < ReadLatMax; d++) begin
      read_due[d]  = read_due[d+1];
      read_pend[d] = read_pend[d+1];
    end
    read_due[ReadLatMax]  = '0;
    read_pend[ReadLatMax] = 1'b0;
    if (read_pend[0]) begin
      rdata <= read_due[0];
    end else begin
      rdata <= {$urandom(), $urandom()};
    end
    if (test_en && we) begin
      store[sel][addr] = wdata;
    end
    if (test_en && re) begin
      read_due[latency_of(sel)] = cell_read(sel, addr, store[sel][addr]) |
          (~width_mask(sel) & {$urandom(), $urandom()});
      read_pend[latency_of(sel)] = 1'b1;
    end
  end

  // ==========================================================================
  // Reference from the specification
  // ==========================================================================

  typedef struct packed {
    logic                test_en;
    logic [MemIdxW-1:0]  sel;
    logic                we;
    logic                re;
    logic [MemAddrW-1:0] addr;
    logic [MemDataW-1:0] wdata;
  } bus_t;

  bus_t                           expect_bus    [          $];
  mem_fail_entry_t                expect_fails  [          $];
  int unsigned                    expect_fail_at[          $];
  bit              [MemDataW-1:0] ref_store     [NumMemories] [MemWords];

  function automatic bit [MemDataW-1:0] width_mask(input int m);
    bit [MemDataW-1:0] mask;
    mask = '0;
    for (int j = 0; j <= int'(setup.mems[m].width_m1); j++) begin
      mask[j] = 1'b1;
    end
    return mask;
  endfunction

  // Bit j of B(a) as the background table gives it
  function automatic bit [MemDataW-1:0] background(input int m, input int b, input int a);
    int unsigned row;
    int unsigned column;
    int unsigned c;
    bit [MemDataW-1:0] value;
    c = setup.mems[m].col_bits;
    row = a >> c;
    column = a % (1 << c);
    value = '0;
    for (int j = 0; j <= int'(setup.mems[m].width_m1); j++) begin
      case (b)
        0: value[j] = 1'b0;
        1: value[j] = ((row + column + j) % 2) == 1;
        2: value[j] = (row % 2) == 1;
        default: value[j] = ((column + j) % 2) == 1;
      endcase
    end
    return value;
  endfunction

  function automatic void push_bus(input bit on, input int m, input bit w, input bit r, input int a,
                                   input bit [MemDataW-1:0] data);
    bus_t entry;
    entry.test_en = on;
    entry.sel     = MemIdxW'(m);
    entry.we      = w;
    entry.re      = r;
    entry.addr    = MemAddrW'(a);
    entry.wdata   = data;
    expect_bus.push_back(entry);
  endfunction

  function automatic void run_reference();
    /*verilator no_inline_task*/
    expect_bus.delete();
    expect_fails.delete();
    expect_fail_at.delete();
    for (int m = 0; m < NumMemories; m++) begin
      int n;
      int k;
      if (!mem_enable[m]) continue;
      n = int'(setup.mems[m].words_m1) + 1;
      push_bus(1, m, 0, 0, 0, '0);
      for (int b = 0; b < NumBackgrounds; b++) begin
        if (!bg_enable[b]) continue;
        for (int e = 0; e <= int'(setup.elem_count_m1); e++) begin
          march_elem_t element;
          element = setup.elements[e];
          k = int'(element.op_count_m1) + 1;
          for (int i = 0; i < n; i++) begin
            int a;
            a = element.down ? n - 1 - i : i;
            for (int o = 0; o < k; o++) begin
              bit [MemDataW-1:0] word;
              word = background(m, b, a);
              if (element.ops[o].invert) word = word ^ width_mask(m);
              if (element.ops[o].write) begin
                push_bus(1, m, 1, 0, a, word);
                ref_store[m][a] = word;
              end else begin
                bit [MemDataW-1:0] bits;
                push_bus(1, m, 0, 1, a, '0);
                bits = (cell_read(m, a, ref_store[m][a]) ^ word) & width_mask(m);
                if (bits != '0) begin
                  mem_fail_entry_t record;
                  record.memory     = MemIdxW'(m);
                  record.background = background_e'(b);
                  record.element    = ElemIdxW'(e);
                  record.operation  = OpIdxW'(o);
                  record.address    = MemAddrW'(a);
                  record.fail_bits  = bits;
                  expect_fails.push_back(record);
                  expect_fail_at.push_back(expect_bus.size() - 1 + latency_of(m));
                end
              end
            end
          end
        end
      end
      for (int d = 0; d < latency_of(m) + 2; d++) begin
        push_bus(1, m, 0, 0, 0, '0);
      end
    end
  endfunction

  // Cycle count of the specification for the enabled memories
  function automatic int unsigned formula_cycles();
    /*verilator no_inline_task*/
    int unsigned total;
    int unsigned b;
    int unsigned k;
    total = 0;
    b = $countones(bg_enable);
    k = 0;
    for (int e = 0; e <= int'(setup.elem_count_m1); e++) begin
      k += int'(setup.elements[e].op_count_m1) + 1;
    end
    for (int m = 0; m < NumMemories; m++) begin
      if (mem_enable[m]) begin
        total += b * k * (int'(setup.mems[m].words_m1) + 1) + latency_of(m) + 3;
      end
    end
    return total;
  endfunction

  // ==========================================================================
  // Setup helpers
  // ==========================================================================

  function automatic march_op_t op_of(input string name);
    march_op_t op;
    op.write  = (name[0] == "w");
    op.invert = (name[1] == "1");
    return op;
  endfunction

  // An element is written as its order and up to six operations
  function automatic march_elem_t element_of(input bit down, input string ops[$]);
    march_elem_t element;
    element = '0;
    element.down = down;
    element.op_count_m1 = 3'(ops.size() - 1);
    foreach (ops[i]) element.ops[i] = op_of(ops[i]);
    return element;
  endfunction

  function automatic void load_march_c_minus();
    setup.elements = '0;
    setup.elements[0] = element_of(0, '{"w0"});
    setup.elements[1] = element_of(0, '{"r0", "w1"});
    setup.elements[2] = element_of(0, '{"r1", "w0"});
    setup.elements[3] = element_of(1, '{"r0", "w1"});
    setup.elements[4] = element_of(1, '{"r1", "w0"});
    setup.elements[5] = element_of(0, '{"r0"});
    setup.elem_count_m1 = 3'd5;
  endfunction

  function automatic void load_march_ss();
    setup.elements = '0;
    setup.elements[0] = element_of(0, '{"w0"});
    setup.elements[1] = element_of(0, '{"r0", "r0", "w0", "r0", "w1"});
    setup.elements[2] = element_of(0, '{"r1", "r1", "w1", "r1", "w0"});
    setup.elements[3] = element_of(1, '{"r0", "r0", "w0", "r0", "w1"});
    setup.elements[4] = element_of(1, '{"r1", "r1", "w1", "r1", "w0"});
    setup.elements[5] = element_of(0, '{"r0"});
    setup.elem_count_m1 = 3'd5;
  endfunction

  function automatic void set_memory(input int m, input int words, input int width,
                                     input int col_bits, input int latency);
    setup.mems[m] = '0;
    setup.mems[m].words_m1 = MemAddrW'(words - 1);
    setup.mems[m].width_m1 = MemWidthW'(width - 1);
    setup.mems[m].col_bits = ColBitsW'(col_bits);
    setup.mems[m].read_latency_m1 = ReadLatW'(latency - 1);
  endfunction

  function automatic void clear_faults();
    for (int m = 0; m < NumMemories; m++) begin
      fault_on[m] = 1'b0;
    end
  endfunction

  function automatic void randomize_contents();
    for (int m = 0; m < NumMemories; m++) begin
      for (int a = 0; a < MemWords; a++) begin
        store[m][a] = {$urandom(), $urandom()};
        ref_store[m][a] = store[m][a];
      end
    end
  endfunction

  // ==========================================================================
  // Run and checks
  // ==========================================================================

  // Removes of the log head during a run, every remove_every cycles when
  // set, with the entries taken and the run offsets of the removes
  int unsigned     remove_every;
  mem_fail_entry_t taken         [$];
  int              remove_offsets[$];
  int unsigned     run_start;
  int unsigned     run_fails;
  int unsigned     last_done;

  // Starts a run the way the endpoint does: clear with the START, then the
  // start pulse some cycles later. Checks the bus in every cycle against
  // the reference and returns with the run ended or aborted.
  task automatic run_and_check(input int abort_offset, input bit immediate = 1'b0);
    /*verilator no_inline_task*/
    int unsigned first;
    int unsigned length;
    int unsigned high_cycles;
    bit          done_seen;
    bit          aborted;
    run_reference();
    length = expect_bus.size();
    if (abort_offset < 0 && length != formula_cycles()) begin
      fail($sformatf("reference gives %0d cycles, formula %0d", length, formula_cycles()));
    end
    // An immediate run clears and starts in the current cycle
    if (!immediate) begin
      @(negedge clk);
      clear_p = 1'b1;
      @(negedge clk);
      clear_p = 1'b0;
      repeat (3) @(negedge clk);
    end else begin
      clear_p = 1'b1;
    end
    start_p   = 1'b1;
    run_start = cycle;
    first     = cycle + 2;
    @(negedge clk);
    start_p = 1'b0;
    clear_p = 1'b0;
    high_cycles = 0;
    done_seen = 0;
    aborted = 0;
    while (cycle < first + length + 4) begin
      int off;
      off = int'(cycle) - int'(first);
      if (abort_offset > -100 && off == abort_offset) begin
        abort   = 1'b1;
        aborted = 1'b1;
      end
      remove_p = 1'b0;
      if (remove_every != 0 && fail_valid && (cycle % remove_every) == 0) begin
        taken.push_back(fail_head);
        remove_offsets.push_back(off);
        remove_p     = 1'b1;
        remove_index = fail_head_index;
      end
      if (aborted) begin
        if (off > abort_offset) begin
          if (test_en || we || re || sel != '0 || addr != '0 || wdata != '0) begin
            fail("memory outputs not zero after abort");
          end
          if (busy) fail("busy after abort");
          if (done_p) fail("done after abort");
        end
      end else if (off >= 0 && off < int'(length)) begin
        bus_t seen;
        bus_t want;
        want = expect_bus[off];
        seen = '{test_en, sel, we, re, addr, wdata};
        if (!test_en || sel != want.sel || we != want.we || re != want.re) begin
          fail($sformatf("bus at offset %0d: %p, expected %p", off, seen, want));
        end else if ((we || re) && addr != want.addr) begin
          fail($sformatf("address at offset %0d: %0d, expected %0d", off, addr, want.addr));
        end else if (we && wdata != want.wdata) begin
          fail($sformatf("write data at offset %0d: %h, expected %h", off, wdata, want.wdata));
        end
        if ((wdata & ~width_mask(sel)) != '0) fail("write data above the width");
        if (!busy) fail("not busy during the run");
        if (done_p) fail("done during the run");
        high_cycles++;
      end else begin
        if (test_en || we || re) fail($sformatf("bus active at offset %0d", off));
        if (off == int'(length)) begin
          if (!done_p) fail("no done in the cycle test enable falls");
          if (busy) fail("busy after the last read");
          done_seen = 1;
          last_done = cycle;
        end else if (done_p) begin
          fail($sformatf("done at offset %0d", off));
        end
        if (off == -1 && !busy) fail("not busy before the select cycle");
      end
      @(negedge clk);
    end
    abort    = 1'b0;
    remove_p = 1'b0;
    if (!aborted) begin
      if (!done_seen) fail("run did not end");
      if (high_cycles != formula_cycles()) begin
        fail($sformatf("test enable high %0d cycles, expected %0d", high_cycles, formula_cycles()));
      end
      $display("run of %0d cycles, %0d failing reads", high_cycles, expect_fails.size());
    end
    repeat (3) @(negedge clk);
  endtask

  // Compares flags, count and log with the reference, then empties the log,
  // first with a stale index that must be ignored. Only failing reads whose
  // compare ended before offset `limit` count when `whole` is clear.
  task automatic check_results(input bit whole, input int limit);
    /*verilator no_inline_task*/
    bit              [NumMemories-1:0] flags;
    int unsigned                       count;
    int unsigned                       logged;
    longint unsigned                   count_max;
    flags = '0;
    count = 0;
    foreach (expect_fails[i]) begin
      // Read data registered, compared, then logged
      if (whole || int'(expect_fail_at[i]) + 2 < limit) begin
        flags[expect_fails[i].memory] = 1'b1;
        count++;
      end
    end
    count_max = (64'd1 << ReadsW) - 1;
    if (fail_flags != flags) fail($sformatf("flags %b, expected %b", fail_flags, flags));
    if (longint'(fail_reads) != ((count > count_max) ? count_max : count)) begin
      fail($sformatf(
           "failing reads %0d, expected %0d (of %0d)",
           fail_reads,
           (count > count_max) ? count_max : count,
           count
           ));
    end
    logged = (count > MemFailFifoDepth) ? MemFailFifoDepth : count;
    if (fail_count != FailCountW'(logged)) begin
      fail($sformatf("log count %0d, expected %0d", fail_count, logged));
    end
    if (fail_overflow != (count > MemFailFifoDepth)) fail("overflow flag wrong");
    for (int i = 0; i < int'(logged); i++) begin
      if (!fail_valid) begin
        fail("log empty too early");
        break;
      end
      if (fail_head_index != FailIndexW'(i)) fail("head index wrong");
      if (fail_head != expect_fails[i]) begin
        fail($sformatf("entry %0d: %p, expected %p", i, fail_head, expect_fails[i]));
      end
      remove_p     = 1'b1;
      remove_index = fail_head_index + 1'b1;
      @(negedge clk);
      remove_p = 1'b0;
      @(negedge clk);
      if (fail_head_index != FailIndexW'(i)) fail("stale remove index was applied");
      remove_p     = 1'b1;
      remove_index = fail_head_index;
      @(negedge clk);
      remove_p = 1'b0;
      @(negedge clk);
    end
    if (fail_valid || fail_count != '0) fail("log not empty after removes");
  endtask

  // With removes during the run, the log holds the failing reads pushed
  // before the first one that found it full. Each failing read is logged two
  // cycles after its data, and a push sees the count before a remove of the
  // same cycle.
  task automatic check_with_removes();
    /*verilator no_inline_task*/
    int unsigned count;
    int unsigned pushed;
    bit          overflow;
    int          next_remove;
    int          last;
    int          meets;
    int          full_meets;
    meets = 0;
    full_meets = 0;
    count = 0;
    pushed = 0;
    overflow = 0;
    next_remove = 0;
    last = (expect_fail_at.size() == 0) ? 0 : int'(expect_fail_at[$]) + 2;
    if (remove_offsets.size() != 0 && remove_offsets[$] > last) last = remove_offsets[$];
    for (int t = 0; t <= last; t++) begin
      bit push;
      bit pop;
      push = 0;
      foreach (expect_fail_at[i]) begin
        if (int'(expect_fail_at[i]) + 2 == t && !overflow) push = 1;
      end
      pop = (next_remove < remove_offsets.size()) && (remove_offsets[next_remove] == t);
      if (push && pop) meets++;
      if (push && count == MemFailFifoDepth) begin
        if (pop) full_meets++;
        overflow = 1;
        push = 0;
      end
      if (pop) next_remove++;
      if (pop && count == 0) fail("remove seen with an empty reference log");
      count = count + push - pop;
      pushed += push;
    end
    if (fail_overflow != overflow) begin
      fail($sformatf("overflow %0d, expected %0d", fail_overflow, overflow));
    end
    while (fail_valid) begin
      taken.push_back(fail_head);
      remove_p     = 1'b1;
      remove_index = fail_head_index;
      @(negedge clk);
      remove_p = 1'b0;
      @(negedge clk);
    end
    if (taken.size() != pushed) fail($sformatf("%0d entries, expected %0d", taken.size(), pushed));
    foreach (taken[i]) begin
      if (i < expect_fails.size() && taken[i] != expect_fails[i]) begin
        fail($sformatf("entry %0d: %p, expected %p", i, taken[i], expect_fails[i]));
      end
    end
    $display("%0d removes during the run, %0d entries logged, overflow %0d, %0d meets, %0d on full",
             remove_offsets.size(), pushed, overflow, meets, full_meets);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic reset_all();
    rst_n        = 1'b0;
    setup        = '0;
    mem_enable   = '0;
    bg_enable    = '0;
    clear_p      = 1'b0;
    start_p      = 1'b0;
    abort        = 1'b0;
    remove_p     = 1'b0;
    remove_index = '0;
    rdata        = '0;
    clear_faults();
    randomize_contents();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic scenario_march_c_minus();
    /*verilator no_inline_task*/
    load_march_c_minus();
    set_memory(0, 16, 8, 2, 1);
    set_memory(2, 37, 64, 0, 3);
    set_memory(5, 1, 1, 0, 4);
    set_memory(7, 24, 13, 3, 2);
    mem_enable = 8'b1010_0101;
    bg_enable  = 4'b1111;
    run_and_check(-100);
    check_results(1, 0);
    bg_enable = 4'b0101;
    run_and_check(-100);
    check_results(1, 0);
  endtask

  task automatic scenario_march_ss();
    /*verilator no_inline_task*/
    load_march_ss();
    set_memory(1, 20, 32, 1, 2);
    set_memory(3, 9, 5, 2, 4);
    set_memory(6, 64, 64, 3, 1);
    mem_enable = 8'b0100_1010;
    bg_enable  = 4'b1010;
    run_and_check(-100);
    check_results(1, 0);
    bg_enable = 4'b1111;
    run_and_check(-100);
    check_results(1, 0);
  endtask

  // March C- on one memory of 1,024 words with read latency 3
  task automatic scenario_cycles();
    /*verilator no_inline_task*/
    load_march_c_minus();
    set_memory(4, 1024, 32, 2, 3);
    mem_enable = 8'b0001_0000;
    bg_enable  = 4'b0001;
    run_and_check(-100);
    if (expect_bus.size() != 10246) fail("engine run is not 10,246 cycles");
    check_results(1, 0);
  endtask

  task automatic random_setup();
    /*verilator no_inline_task*/
    setup = '0;
    for (int e = 0; e < MaxElements; e++) begin
      setup.elements[e] = '0;
      setup.elements[e].down = 1'($urandom_range(1));
      setup.elements[e].op_count_m1 = 3'($urandom_range(5));
      for (int o = 0; o < MaxElemOps; o++) begin
        setup.elements[e].ops[o] = march_op_t'($urandom_range(3));
      end
    end
    // First element writes, so reads see written data
    setup.elements[0].ops[0].write = 1'b1;
    setup.elem_count_m1 = 3'($urandom_range(7));
    for (int m = 0; m < NumMemories; m++) begin
      set_memory(m, $urandom_range(1, 12), $urandom_range(1, 64), $urandom_range(3), $urandom_range(
                 1, 4));
    end
    mem_enable = NumMemories'($urandom_range(1, 255));
    bg_enable  = NumBackgrounds'($urandom_range(1, 15));
  endtask

  task automatic scenario_random(input int runs);
    /*verilator no_inline_task*/
    for (int r = 0; r < runs; r++) begin
      random_setup();
      // The first run uses all eight elements
      if (r == 0) setup.elem_count_m1 = 3'(MaxElements - 1);
      clear_faults();
      if ($urandom_range(1)) begin
        int m;
        m = $urandom_range(NumMemories - 1);
        fault_on[m] = 1'b1;
        fault_all[m] = 1'($urandom_range(1));
        fault_addr[m] = $urandom_range(int'(setup.mems[m].words_m1));
        fault_mask[m] = {$urandom(), $urandom()};
        fault_value[m] = {$urandom(), $urandom()};
      end
      run_and_check(-100);
      check_results(1, 0);
    end
  endtask

  // A stuck bit at one address of one memory, and a stuck data bit at every
  // address of another, which overflows the log
  task automatic scenario_stuck();
    /*verilator no_inline_task*/
    load_march_c_minus();
    set_memory(1, 16, 16, 2, 2);
    set_memory(4, 32, 40, 1, 3);
    mem_enable = 8'b0001_0010;
    bg_enable  = 4'b0011;
    fault_on[1]    = 1'b1;
    fault_all[1]   = 1'b0;
    fault_addr[1]  = 5;
    fault_mask[1]  = 64'h0000_0000_0000_0100;
    fault_value[1] = '0;
    run_and_check(-100);
    if (expect_fails.size() == 0 || expect_fails.size() > MemFailFifoDepth) begin
      fail("stuck cell case does not give one to eight failing reads");
    end
    check_results(1, 0);
    fault_on[4]    = 1'b1;
    fault_all[4]   = 1'b1;
    fault_mask[4]  = 64'h0000_0080_0000_0000;
    fault_value[4] = 64'h0000_0080_0000_0000;
    run_and_check(-100);
    if (expect_fails.size() <= MemFailFifoDepth) fail("overflow case does not overflow");
    check_results(1, 0);
  endtask

  // Abort in the select cycle, mid-operation, in the drain, in the cycle
  // before test enable falls, and at the second memory's select. Each run is
  // followed by a full run that must pass.
  task automatic scenario_abort();
    /*verilator no_inline_task*/
    int unsigned length;
    int          offsets[$];
    load_march_c_minus();
    set_memory(2, 8, 12, 1, 4);
    set_memory(3, 6, 64, 0, 2);
    mem_enable     = 8'b0000_1100;
    bg_enable      = 4'b0110;
    fault_on[2]    = 1'b1;
    fault_all[2]   = 1'b1;
    fault_mask[2]  = 64'h0000_0000_0000_0801;
    fault_value[2] = 64'h0000_0000_0000_0001;
    run_reference();
    length = expect_bus.size();
    // Offsets count from the first select cycle. Offset -1 is the cycle after
    // the start pulse.
    offsets = '{
        -1,
        0,
        17,
        40,
        int'(8 * 10 * 2) + 2,
        int'(8 * 10 * 2) + 6,
        int'(length) - 2,
        int'(length) - 1
    };
    foreach (offsets[i]) begin
      run_and_check(offsets[i]);
      check_results(0, offsets[i]);
      run_and_check(-100);
      check_results(1, 0);
    end
  endtask

  // Reset in the select cycle, mid-operation and in the drain, each followed
  // by a run cleared and started in the first cycle after the release. The
  // memory outputs must fall with the reset, before any clock edge.
  task automatic scenario_reset();
    /*verilator no_inline_task*/
    int offsets[$];
    load_march_c_minus();
    set_memory(0, 12, 20, 2, 3);
    mem_enable     = 8'b0000_0001;
    bg_enable      = 4'b1001;
    fault_on[0]    = 1'b1;
    fault_all[0]   = 1'b0;
    fault_addr[0]  = 7;
    fault_mask[0]  = 64'h0000_0000_0008_0000;
    fault_value[0] = 64'h0000_0000_0008_0000;
    offsets        = '{0, 50, 243};
    foreach (offsets[i]) begin
      int unsigned first;
      @(negedge clk);
      clear_p = 1'b1;
      @(negedge clk);
      clear_p = 1'b0;
      start_p = 1'b1;
      first   = cycle + 2;
      @(negedge clk);
      start_p = 1'b0;
      while (cycle < first + offsets[i]) @(negedge clk);
      if (!test_en) fail("run not active at the reset");
      rst_n = 1'b0;
      #(HalfPeriod / 4);
      if (test_en || we || re || sel != '0 || addr != '0 || wdata != '0 || busy || done_p) begin
        fail("outputs not at reset values during reset");
      end
      if (fail_reads != '0 || fail_flags != '0 || fail_count != '0 || fail_overflow) begin
        fail("results not cleared by reset");
      end
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      run_and_check(-100, 1'b1);
      check_results(1, 0);
    end
  endtask

  // A stuck data bit with the head removed during the run at three rates,
  // so pushes and removes meet, also on a full log
  task automatic scenario_remove();
    /*verilator no_inline_task*/
    int rates[$];
    load_march_c_minus();
    set_memory(6, 20, 24, 1, 2);
    mem_enable     = 8'b0100_0000;
    bg_enable      = 4'b0101;
    fault_on[6]    = 1'b1;
    fault_all[6]   = 1'b1;
    fault_mask[6]  = 64'h0000_0000_0040_0000;
    fault_value[6] = '0;
    rates          = '{1, 3, 5, 6, 7, 9};
    foreach (rates[i]) begin
      taken.delete();
      remove_offsets.delete();
      remove_every = rates[i];
      run_and_check(-100);
      remove_every = 0;
      check_with_removes();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string scenario;

  initial begin
    int seed;
    errors = 0;
    remove_every = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "march_c_minus";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_all();
    case (scenario)
      "march_c_minus": scenario_march_c_minus();
      "march_ss":      scenario_march_ss();
      "cycles":        scenario_cycles();
      "random":        scenario_random(12);
      "stuck":         scenario_stuck();
      "abort":         scenario_abort();
      "reset":         scenario_reset();
      "remove":        scenario_remove();
      default:         fail($sformatf("unknown scenario %s", scenario));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
