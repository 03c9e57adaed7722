// ============================================================================
// tb_top_hold_drop.svh
// Scan-in hold at an abort, fail log drop interrupt
// ============================================================================

  // ==========================================================================
  // Case steps
  // ==========================================================================

  localparam logic [31:0] IntFailLog = 32'h0000_0008;
  localparam int unsigned FailLevelLsb = 16;
  localparam int unsigned DropMaxWindows = 256;
  localparam int unsigned ResetSettleCycles = 8;

  bit                 hold_enable;
  int unsigned        hold_domain;
  int unsigned        hold_phase;
  int unsigned        hold_pulses;
  bit                 hold_abort_seen;
  longint             hold_abort_cycle;

  bit                 log_drop_enable;
  bit                 drop_stop;
  bit                 log_drop_done;
  bit                 drop_full_seen;
  bit                 drop_after_clear;
  bit                 drop_written_after_pop;
  int unsigned        drop_sessions;
  int unsigned        drop_session_of [NumDomains];
  int unsigned        drop_failed     [NumDomains];
  int unsigned        drop_first      [NumDomains];
  int unsigned        drop_next       [NumDomains];
  int unsigned        drop_logged     [NumDomains];
  int unsigned        drop_windows;
  logic        [15:0] drop_window     [DropMaxWindows];
  logic        [15:0] drop_last       [DropMaxWindows];
  logic        [63:0] drop_signature  [DropMaxWindows];
  int unsigned        drop_popped;
  int unsigned        drop_gaps;

  task automatic hold_drop_read();
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [63:0] field [NumFields];

    fd = $fopen({casedir, "/", case_name, ".hold_drop"}, "r");
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %s\n",
          key,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          label
      );
      if (count < 8) break;
      case (key)
        "scan_hold": begin
          hold_enable     = 1'b1;
          hold_domain     = field[0];
          hold_phase      = field[1];
          hold_pulses     = field[2];
        end
        "log_drop": log_drop_enable = 1'b1;
        "drop_session": begin
          drop_session_of[field[1]] = field[0];
          drop_failed[field[1]]     = field[2];
          drop_first[field[1]]      = drop_windows;
          drop_sessions++;
        end
        "drop_window": begin
          if (drop_windows < DropMaxWindows) begin
            drop_window[drop_windows]    = field[1][15:0];
            drop_last[drop_windows]      = field[2][15:0];
            drop_signature[drop_windows] = {field[4][31:0], field[3][31:0]};
            drop_windows++;
          end else begin
            fail("log_drop: more failing windows than the bench holds");
          end
        end
        "end": ;
        default: fail($sformatf("unknown hold_drop line %s", key));
      endcase
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Scan-in hold
  // ==========================================================================

  // In every case, dom_scan_in may change only at an edge that starts a
  // shift pulse cycle, one with dom_clk_en and dom_scan_en both high. The
  // registered outputs are sampled at the falling edge. A reset may clear
  // them to zero, which reaches the ports up to a few edges after the reset
  // input falls.
  logic        [NumChains-1:0] scan_in_seen  [NumDomains];
  bit                          scan_in_known [NumDomains];
  int unsigned                 scan_in_settle[NumDomains];
  longint                      scan_hold_edges;
  longint                      scan_hold_changes;
  int unsigned                 scan_hold_errors;

  function automatic int unsigned bits_changed(input logic [NumChains-1:0] a,
                                               input logic [NumChains-1:0] b);
    int unsigned count;

    count = 0;
    for (int c = 0; c < NumChains; c++) if (a[c] !== b[c]) count++;
    return count;
  endfunction

  always @(negedge clk) begin
    logic [NumChains-1:0] now;
    bit                   pulse;
    bit                   reset_near;

    for (int d = 0; d < NumDomains; d++) begin
      now = u_device.dom_scan_in[d];
      if (!por_n || !rst_n || !u_device.dom_pwr_on[d]) scan_in_settle[d] = 0;
      else if (scan_in_settle[d] < ResetSettleCycles) scan_in_settle[d]++;
      reset_near = scan_in_settle[d] < ResetSettleCycles;
      pulse = u_device.dom_clk_en[d] === 1'b1 && u_device.dom_scan_en[d] === 1'b1;
      if (scan_in_known[d]) begin
        scan_hold_edges++;
        if (now !== scan_in_seen[d]) begin
          scan_hold_changes++;
          if (!pulse && !(reset_near && now === '0)) begin
            scan_hold_errors++;
            fail($sformatf(
                 "domain %0d: dom_scan_in changed in %0d bits at cycle %0d with dom_clk_en %b dom_scan_en %b, not a shift pulse",
                 d,
                 bits_changed(
                     now, scan_in_seen[d]
                 ),
                 cycle,
                 u_device.dom_clk_en[d],
                 u_device.dom_scan_en[d]
                 ));
          end
        end
      end
      scan_in_seen[d]  = now;
      scan_in_known[d] = !$isunknown(now);
    end
  end

  // abort_req rises after some shift pulses of one phase and stays high
  // until the domain shows the outside-test values again
  task automatic hold_abort();
    /*verilator no_inline_task*/
    int unsigned d;
    int unsigned pulses;

    d = hold_domain;
    wait (u_device.dom_iso_req[d]);
    while (gen_domain_patterns(d) < hold_phase) @(negedge clk);
    pulses = 0;
    while (pulses < hold_pulses) begin
      @(negedge clk);
      if (u_device.dom_clk_en[d] && u_device.dom_scan_en[d]) pulses++;
    end
    $display("scan_hold: abort_req raised after %0d pulses of phase %0d on domain %0d, cycle %0d",
             pulses, gen_domain_patterns(d), d, cycle);
    u_device.abort_req = 1'b1;
    do @(negedge clk); while (!u_device.dom_clk_en[d] || u_device.dom_scan_en[d]);
    hold_abort_seen  = 1'b1;
    hold_abort_cycle = cycle;
    repeat (16) @(negedge clk);
    u_device.abort_req = 1'b0;
  endtask

  // ==========================================================================
  // Fail log drop
  // ==========================================================================

  function automatic int unsigned fail_level(input logic [31:0] word);
    return (word >> FailLevelLsb) & 32'h1F;
  endfunction

  // One head entry against the model's failing windows of its session. The
  // first 16 entries were written before any drop, so each session's part
  // of them follows its failing windows without a gap. Later entries may
  // skip windows that the full log dropped.
  task automatic drop_entry(input logic [31:0] word[4]);
    /*verilator no_inline_task*/
    int unsigned d;
    int unsigned e;
    int unsigned found;
    bit          first_part;

    d = word[0][25:24];
    first_part = drop_popped < FailLogDepth;
    drop_popped++;
    drop_logged[d]++;
    if (word[0][29:28] != 0) begin
      fail($sformatf("log_drop: entry %0d of domain %0d has KIND or CHAIN set (0x%08h)",
                     drop_popped, d, word[0]));
      return;
    end
    found = drop_failed[d];
    for (int k = drop_next[d]; k < drop_failed[d]; k++) begin
      e = drop_first[d] + k;
      if (drop_window[e] == word[0][15:0]) begin
        found = k;
        break;
      end
      if (first_part) break;
    end
    if (found == drop_failed[d]) begin
      fail($sformatf(
           "log_drop: entry %0d, domain %0d window %0d: model's next failing window is %0d of %0d",
           drop_popped,
           d,
           word[0][15:0],
           drop_next[d],
           drop_failed[d]
           ));
      return;
    end
    if (found != drop_next[d]) drop_gaps++;
    e = drop_first[d] + found;
    if (word[1][15:0] != drop_last[e] || {word[3], word[2]} != drop_signature[e])
      fail($sformatf(
           "log_drop: entry %0d, domain %0d window %0d: last %0d signature %016h, model %0d %016h",
           drop_popped,
           d,
           word[0][15:0],
           word[1][15:0],
           {word[3], word[2]},
           drop_last[e],
           drop_signature[e]
           ));
    drop_next[d] = found + 1;
  endtask

  // Reads the head, checks it and pops it. Returns 0 on an empty log.
  task automatic drop_pop(output bit valid, output bit overflow);
    /*verilator no_inline_task*/
    logic [31:0] word[4];

    u_device.u_apb.read(RegFailLog0, word[0]);
    valid    = word[0][31];
    overflow = word[0][30];
    if (!valid) return;
    u_device.u_apb.read(RegFailLog1, word[1]);
    u_device.u_apb.read(RegFailLog2, word[2]);
    u_device.u_apb.read(RegFailLog3, word[3]);
    u_device.u_apb.write(RegFailPop, 32'h1);
    drop_entry(word);
  endtask

  // Software pops nothing until the log is full. FAIL_LOG is cleared then,
  // must stay clear while an arriving entry is dropped, and is set again by
  // the first entry written after one pop.
  task automatic drop_sequence();
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [31:0] status;
    bit          valid;
    bit          overflow;
    bit          emptied;

    wait (rst_n);

    // Log full, nothing dropped yet
    do begin
      u_device.u_apb.read(RegFailLog1, data);
      if (fail_level(data) == FailLogDepth) break;
    end while (!drop_stop);
    if (fail_level(data) != FailLogDepth) begin
      fail($sformatf("log_drop: the fail log never filled, LEVEL %0d", fail_level(data)));
      log_drop_done = 1'b1;
      return;
    end
    drop_full_seen = 1'b1;
    u_device.u_apb.read(RegFailLog0, data);
    if (data[30]) fail("log_drop: OVERFLOW already set when LEVEL first read 16");
    u_device.u_apb.read(RegIntStatus, status);
    if (!(status & IntFailLog)) fail("log_drop: INT_STATUS.FAIL_LOG clear with 16 entries written");
    $display("log_drop: LEVEL 16 with OVERFLOW clear at cycle %0d, FAIL_LOG cleared", cycle);
    u_device.u_apb.write(RegIntClear, IntFailLog);

    // The drop must come after the clear, or the check below proves nothing
    u_device.u_apb.read(RegFailLog0, data);
    if (data[30]) fail("log_drop: an entry was dropped before INT_CLEAR, the check cannot run");
    u_device.u_apb.read(RegIntStatus, status);
    if (status & IntFailLog) fail("log_drop: INT_STATUS.FAIL_LOG set again after INT_CLEAR");

    // Next arrival, dropped
    do u_device.u_apb.read(RegFailLog0, data); while (!data[30] && !drop_stop);
    if (!data[30]) begin
      fail("log_drop: no entry arrived at the full log");
      log_drop_done = 1'b1;
      return;
    end
    drop_after_clear = 1'b1;
    u_device.u_apb.read(RegFailLog1, data);
    u_device.u_apb.read(RegIntStatus, status);
    $display("log_drop: OVERFLOW set at cycle %0d, LEVEL %0d, INT_STATUS 0x%08h", cycle,
             fail_level(data), status);
    if (fail_level(data) != FailLogDepth)
      fail($sformatf("log_drop: LEVEL %0d after the drop, nothing was popped", fail_level(data)));
    if (status & IntFailLog)
      fail("log_drop: INT_STATUS.FAIL_LOG set by an entry that the full fail log dropped");

    // One pop, then the next entry is written. FAIL_LOG is cleared first, so
    // that only the write can set it.
    u_device.u_apb.write(RegIntClear, IntFailLog);
    drop_pop(valid, overflow);
    if (!valid) fail("log_drop: full log read empty");
    do u_device.u_apb.read(RegFailLog1, data); while (fail_level(data) != FailLogDepth &&
                                                     !drop_stop);
    if (fail_level(data) != FailLogDepth) begin
      fail("log_drop: no entry written after the pop");
    end else begin
      drop_written_after_pop = 1'b1;
      u_device.u_apb.read(RegIntStatus, status);
      $display("log_drop: entry written after the pop by cycle %0d, INT_STATUS 0x%08h", cycle,
               status);
      if (!(status & IntFailLog))
        fail("log_drop: INT_STATUS.FAIL_LOG clear after an entry was written");
    end

    // Drain as the program runs, then empty. OVERFLOW stays until the log
    // has been emptied.
    emptied = 1'b0;
    forever begin
      drop_pop(valid, overflow);
      if (valid && !emptied && !overflow)
        fail($sformatf("log_drop: OVERFLOW clear at entry %0d before the log was emptied",
                       drop_popped));
      if (!valid) begin
        emptied = 1'b1;
        if (drop_stop) break;
        repeat (8) @(posedge clk);
      end
    end
    log_drop_done = 1'b1;
  endtask

  // ==========================================================================
  // Start and finish
  // ==========================================================================

  initial begin
    hold_enable = 1'b0;
    hold_abort_seen = 1'b0;
    log_drop_enable = 1'b0;
    drop_stop = 1'b0;
    log_drop_done = 1'b0;
    drop_full_seen = 1'b0;
    drop_after_clear = 1'b0;
    drop_written_after_pop = 1'b0;
    drop_sessions = 0;
    drop_windows = 0;
    drop_popped = 0;
    drop_gaps = 0;
    scan_hold_edges = 0;
    scan_hold_changes = 0;
    scan_hold_errors = 0;
    for (int d = 0; d < NumDomains; d++) begin
      scan_in_known[d] = 1'b0;
      scan_in_settle[d] = 0;
      drop_failed[d] = 0;
      drop_next[d] = 0;
      drop_logged[d] = 0;
    end
    wait (u_device.plants_loaded);
    hold_drop_read();
    fork
      if (hold_enable) hold_abort();
      if (log_drop_enable) drop_sequence();
    join_none
  end

  task automatic hold_drop_finish();
    /*verilator no_inline_task*/
    $display("MEASURE scan_hold_edges=%0d scan_in_changes=%0d violations=%0d", scan_hold_edges,
             scan_hold_changes, scan_hold_errors);
    if (hold_enable) begin
      if (!hold_abort_seen) fail("scan_hold: the abort never reached the domain's ports");
      else $display("scan_hold: abort edge at cycle %0d", hold_abort_cycle);
    end
    if (!log_drop_enable) return;
    drop_stop = 1'b1;
    wait (log_drop_done);
    $display("MEASURE log_drop entries_read=%0d gaps=%0d %s", drop_popped, drop_gaps, $sformatf(
             "per_domain=%0d,%0d,%0d,%0d", drop_logged[0], drop_logged[1], drop_logged[2],
             drop_logged[3]));
    if (drop_sessions != num_sessions)
      fail($sformatf("log_drop: %0d sessions in the table, %0d in the program", drop_sessions,
                     num_sessions));
    if (!drop_full_seen || !drop_after_clear || !drop_written_after_pop)
      fail("log_drop: the full, dropped and written steps were not all met");
    if (drop_popped <= FailLogDepth)
      fail($sformatf("log_drop: %0d entries read, more than 16 wanted", drop_popped));
  endtask
