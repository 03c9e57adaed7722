// ============================================================================
// tb_top_triggers.svh
// Trigger, timer and in-run stimulus of tb_top
// ============================================================================

// ==========================================================================
// Constants
// ==========================================================================

localparam logic [11:0] TrigRegBaseKeyOn = 12'h014;
localparam logic [11:0] TrigRegBaseTimer = 12'h01C;
localparam logic [11:0] TrigRegTimerPeriod = 12'h024;
localparam logic [11:0] TrigRegOverrun = 12'h050;

localparam logic [31:0] TrigEnKeyOn = 32'h0000_0002;
localparam logic [31:0] TrigEnTimer = 32'h0000_0008;
localparam logic [31:0] TrigCtrlClearRefused = 32'h0000_0004;
localparam logic [31:0] TrigStatusAborting = 32'h0000_0002;
localparam logic [31:0] TrigStatusRefused = 32'h0000_0100;
localparam logic [31:0] TrigIntRefused = 32'h0000_0004;
localparam logic [31:0] TrigIntOverrun = 32'h0000_0010;
localparam logic [31:0] TrigAlarmProgram = 32'h0000_0001;

localparam int unsigned ProgAborted = 3;
localparam int unsigned TriggerKeyOn = 1;
localparam int unsigned TriggerKeyOff = 2;
localparam int unsigned TriggerTimer = 3;
localparam int unsigned TimerUnit = 1024;
localparam int unsigned MaxPrograms = 8;
localparam int unsigned InrunRuns = 8;

// A refused start is read back from STATUS no earlier than this after the
// CTRL write, which leaves room for the pulse to cross the scheduler
localparam int unsigned RefusedLatency = 8;

// An idle block past its quiet period reads the first descriptor of a
// triggered program within this many cycles
localparam int unsigned StartReadLatency = 16;

// Base of a trigger that has no program in the image. Any read there is
// outside the case's regions and counts as a memory model error.
localparam logic [31:0] UnmappedBase = 32'h000F_0000;

// ==========================================================================
// Case settings
// ==========================================================================

int unsigned        trig_mode;
int unsigned        trig_programs;
logic        [31:0] trig_base             [MaxPrograms];
int unsigned        trig_kind             [MaxPrograms];
int unsigned        timer_period;
int unsigned        trig_settle;
int unsigned        abort_domains;
int unsigned        collide_offsets;

function automatic bit trig_setting(input string key, input logic [63:0] value[NumFields]);
  case (key)
    "trig_mode": trig_mode = value[0];
    "trig_program": begin
      trig_base[value[0]] = value[1][31:0];
      trig_kind[value[0]] = value[2];
      if (value[0] + 1 > trig_programs) trig_programs = value[0] + 1;
    end
    "timer_period": timer_period = value[0];
    "settle": trig_settle = value[0];
    "abort_domains": abort_domains = value[0];
    "collide": collide_offsets = value[0];
    "axi_fixed": begin
      u_device.u_mem.latency_min = value[0];
      u_device.u_mem.latency_max = value[0];
      u_device.u_mem.arready_percent = 100;
      u_device.u_mem.rvalid_percent = 100;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// Base of the first program of a trigger in the image
function automatic logic [31:0] trig_base_of(input int unsigned kind);
  for (int k = 0; k < trig_programs; k++) if (trig_kind[k] == kind) return trig_base[k];
  return UnmappedBase;
endfunction

// ==========================================================================
// Port observation
// ==========================================================================

logic        [31:0] trig_en_value;
longint             timer_enable_cycle;
longint             sw_start_cycle;
longint             first_read_cycle;
longint             alarm_cycle;
longint             first_pass_cycle;
int unsigned        inrun_tested;
bit                 inrun_check;
bit                 inrun_pass_only;

// The timer counts from the end of the TRIG_EN write that enables it
always @(posedge clk) begin
  if (!por_n) begin
    trig_en_value <= '0;
  end else if (u_device.apb_psel && u_device.apb_penable && u_device.apb_pready &&
               u_device.apb_pwrite && u_device.apb_paddr == RegTrigEn) begin
    if (u_device.apb_pwdata[3] && !trig_en_value[3]) timer_enable_cycle <= cycle;
    trig_en_value <= u_device.apb_pwdata;
  end
  if (u_device.apb_psel && u_device.apb_penable && u_device.apb_pready && u_device.apb_pwrite &&
      u_device.apb_paddr == RegCtrl && u_device.apb_pwdata[0])
    sw_start_cycle <= cycle;
  if (u_device.axi_arvalid && u_device.axi_arready && first_read_cycle < 0)
    first_read_cycle <= cycle;
  if (u_device.fc_alarm && alarm_cycle < 0) alarm_cycle <= cycle;
  if (u_device.fc_event_valid && u_device.fc_event_verdict == VerdictPass && first_pass_cycle < 0)
    first_pass_cycle <= cycle;
end

initial begin
  first_read_cycle = -1;
  alarm_cycle = -1;
  first_pass_cycle = -1;
end

jlb_tb_inrun_monitor #(
    .NumDomains(NumDomains)
) u_inrun (
    .clk             (clk),
    .por_n           (por_n),
    .check_enable    (inrun_check),
    .pass_only       (inrun_pass_only),
    .tested          (NumDomains'(inrun_tested)),
    .dom_clk_en      (u_device.dom_clk_en),
    .dom_iso_req     (u_device.dom_iso_req),
    .dom_rst_req     (u_device.dom_rst_req),
    .dom_iso_ack     (u_device.dom_iso_ack),
    .dom_rst_ack     (u_device.dom_rst_ack),
    .traffic_errors  (u_device.traffic_errors),
    .traffic_words   (u_device.traffic_words),
    .fc_event_valid  (u_device.fc_event_valid),
    .fc_event_domain (u_device.fc_event_domain),
    .fc_event_verdict(u_device.fc_event_verdict)
);

// ==========================================================================
// Shared steps
// ==========================================================================

task automatic trig_registers(input logic [31:0] enable);
  /*verilator no_inline_task*/
  logic [31:0] data;

  u_device.u_apb.read(RegId, data);
  if (data !== IdValue) fail($sformatf("ID reads 0x%08h", data));
  u_device.u_apb.write(RegIntEnable, IntProgEnd);
  if (budget != 0) u_device.u_apb.write(RegBudget, budget);
  if (hs_timeout != 0) u_device.u_apb.write(RegHsTimeout, hs_timeout);
  if (status_timeout != 0) u_device.u_apb.write(RegStatusTimeout, status_timeout);
  u_device.u_apb.write(RegBaseSw, trig_base_of(TriggerSw));
  u_device.u_apb.write(TrigRegBaseKeyOn, trig_base_of(TriggerKeyOn));
  u_device.u_apb.write(RegBaseKeyOff, trig_base_of(TriggerKeyOff));
  u_device.u_apb.write(TrigRegBaseTimer, trig_base_of(TriggerTimer));
  u_device.u_apb.write(TrigRegTimerPeriod, timer_period);
  u_device.u_apb.write(RegTrigEn, enable);
  @(posedge clk);
endtask

task automatic pulse_key_on();
  /*verilator no_inline_task*/
  @(posedge clk);
  u_device.key_on <= 1'b1;
  repeat (8) @(posedge clk);
  u_device.key_on <= 1'b0;
endtask

task automatic expect_register(input logic [11:0] address, input logic [31:0] mask,
                               input logic [31:0] value, input string step);
  /*verilator no_inline_task*/
  logic [31:0] data;

  u_device.u_apb.read(address, data);
  if ((data & mask) != value)
    fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", step,
                   address, data, value, mask));
endtask

task automatic expect_trigger(input int unsigned kind);
  /*verilator no_inline_task*/
  expect_register(RegStatus, 32'h3 << TriggerLsb, kind << TriggerLsb, "STATUS.TRIGGER");
endtask

// Waits for a domain to be in the shift of the given pattern
task automatic wait_shifting(input int unsigned d, input int unsigned pattern);
  /*verilator no_inline_task*/
  while (gen_domain_patterns(d) < pattern || !u_device.dom_iso_req[d]) @(posedge clk);
  wait (u_device.dom_scan_en[d] && u_device.dom_clk_en[d]);
endtask

// Poll for the end of a program that is known to have started
task automatic wait_idle(input longint limit);
  /*verilator no_inline_task*/
  logic   [31:0] data;
  longint        start;

  start = cycle;
  forever begin
    repeat (16) @(posedge clk);
    u_device.u_apb.read(RegStatus, data);
    if (!(data & StatusBusy)) break;
    if (cycle - start > limit) begin
      fail($sformatf("program still busy after %0d cycles", limit));
      break;
    end
  end
endtask

// No program starts: BUSY stays low, no read, no report, no isolation
task automatic expect_nothing_starts(input int unsigned cycles, input string step);
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned bursts;
  int unsigned events;

  bursts = u_device.u_mem.bursts;
  events = u_device.u_fc.events.size();
  for (int k = 0; k < cycles; k += 64) begin
    repeat (64) @(posedge clk);
    u_device.u_apb.read(RegStatus, data);
    if (data & StatusBusy) begin
      fail($sformatf("%s: a program started (STATUS 0x%08h)", step, data));
      break;
    end
  end
  if (u_device.u_mem.bursts != bursts)
    fail($sformatf("%s: %0d reads", step, u_device.u_mem.bursts - bursts));
  if (u_device.u_fc.events.size() != events) fail($sformatf("%s: session reported", step));
  if (u_device.dom_iso_req != '0) fail($sformatf("%s: a domain is isolated", step));
endtask

// ==========================================================================
// Key-on program from its own base
// ==========================================================================

task automatic trig_keyon_base();
  /*verilator no_inline_task*/
  trig_registers(TrigEnSw | TrigEnKeyOn | TrigEnKeyOff);
  pulse_key_on();
  wait_program_end(watchdog_cycles);
  expect_trigger(TriggerKeyOn);
endtask

// ==========================================================================
// Key-on during a key-off program
// ==========================================================================

// The key-off program shifts on every domain of abort_domains when key_on
// rises. Its sessions end ABORT, the alarm rises with its end, and the key-on
// program runs after it.
task automatic trig_keyon_abort();
  /*verilator no_inline_task*/
  logic [31:0] data;

  trig_registers(TrigEnKeyOn | TrigEnKeyOff);
  pulse_key_off();
  for (int d = 0; d < NumDomains; d++) if (abort_domains[d]) wait_shifting(d, 8);
  for (int d = 0; d < NumDomains; d++) begin
    if (abort_domains[d] && !(u_device.dom_scan_en[d] && u_device.dom_iso_req[d]))
      fail($sformatf("keyon_abort: domain %0d not shifting when key_on rose", d));
  end
  $display("keyon_abort: key_on rises at cycle %0d", cycle);
  inrun_tested = abort_domains;
  inrun_check  = 1'b1;
  pulse_key_on();
  wait (alarm_cycle >= 0);
  u_device.u_apb.read(RegStatus, data);
  if (((data >> ProgResultLsb) & 7) != ProgAborted || !(data & StatusBusy))
    fail($sformatf("keyon_abort: STATUS 0x%08h after the alarm, expected ABORTED and BUSY", data));
  wait_program_end(watchdog_cycles);
  inrun_check = 1'b0;
  $display("MEASURE keyon_abort alarm_cycle=%0d first_pass_cycle=%0d", alarm_cycle,
           first_pass_cycle);
  if (alarm_cycle < 0) fail("keyon_abort: fc_alarm never rose");
  else if (first_pass_cycle >= 0 && first_pass_cycle < alarm_cycle)
    fail("keyon_abort: a key-on session passed before the key-off program raised its alarm");
  expect_trigger(TriggerKeyOn);
  expect_register(RegAlarmStatus, TrigAlarmProgram, TrigAlarmProgram, "keyon_abort alarm");
endtask

// ==========================================================================
// Timer program and overrun
// ==========================================================================

// One expiry falls while the program runs. The timer is switched off once it
// has been counted, so the expiry after the program would find it idle. The
// key triggers are then enabled and pulsed while the program still runs.
task automatic trig_timer_overrun();
  /*verilator no_inline_task*/
  logic   [31:0] data;
  longint        start;
  longint        expected;
  int unsigned   events;

  trig_registers(TrigEnTimer);
  expected = timer_enable_cycle + longint'(timer_period) * TimerUnit;
  wait (first_read_cycle >= 0);
  $display("timer: enabled at cycle %0d, first read at cycle %0d, expiry due at %0d",
           timer_enable_cycle, first_read_cycle, expected);
  if (first_read_cycle < expected)
    fail($sformatf("timer: program read at cycle %0d, before the expiry at %0d", first_read_cycle,
                   expected));
  if (first_read_cycle > expected + StartReadLatency)
    fail($sformatf("timer: first read at cycle %0d, expiry at %0d", first_read_cycle, expected));

  start = cycle;
  forever begin
    repeat (64) @(posedge clk);
    u_device.u_apb.read(TrigRegOverrun, data);
    if (data[15:0] != 0 || cycle - start > 2 * timer_period * TimerUnit) break;
  end
  if (data[15:0] != 1) fail($sformatf("timer: OVERRUN %0d at the second expiry", data[15:0]));
  u_device.u_apb.read(RegStatus, data);
  if (!(data & StatusBusy)) fail("timer: program ended before the second expiry");
  u_device.u_apb.write(RegTrigEn, TrigEnKeyOn | TrigEnKeyOff);
  $display("timer: overrun counted and timer off at cycle %0d", cycle);

  // Key triggers during a timer program are ignored, and none is kept
  pulse_key_on();
  pulse_key_off();
  u_device.u_apb.read(RegStatus, data);
  if (!(data & StatusBusy) || (data & TrigStatusAborting))
    fail($sformatf("timer: STATUS 0x%08h after key-on and key-off during the program", data));

  wait_program_end(watchdog_cycles);
  expect_trigger(TriggerTimer);
  expect_register(TrigRegOverrun, 32'hFFFF, 1, "timer OVERRUN");
  expect_register(RegIntStatus, TrigIntOverrun, TrigIntOverrun, "timer INT_STATUS.OVERRUN");
  events = u_device.u_fc.events.size();
  expect_nothing_starts(2 * timer_period * TimerUnit, "timer after the program");
  if (u_device.u_fc.events.size() != events) fail("timer: a second program ran");
endtask

// ==========================================================================
// Software start while a program runs
// ==========================================================================

task automatic trig_sw_refused();
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned d;

  trig_registers(TrigEnSw | TrigEnKeyOff);
  pulse_key_off();
  d = 0;
  while (d < NumDomains && domain_sessions[d].size() == 0) d++;
  wait_shifting(d, 4);
  u_device.u_apb.write(RegCtrl, CtrlSwStart);
  repeat (RefusedLatency) @(posedge clk);
  u_device.u_apb.read(RegStatus, data);
  $display("sw_refused: SW_START at cycle %0d, STATUS 0x%08h", cycle, data);
  if (!(data & StatusBusy)) fail("sw_refused: program not running at the software start");
  if (!(data & TrigStatusRefused)) fail("sw_refused: STATUS.START_REFUSED not set");
  expect_register(RegIntStatus, TrigIntRefused, TrigIntRefused, "INT_STATUS.START_REFUSED");
  if (!u_device.dom_iso_req[d] || !u_device.dom_scan_en[d])
    fail("sw_refused: session stopped shifting at the refused start");
  u_device.u_apb.write(RegCtrl, TrigCtrlClearRefused);
  expect_register(RegStatus, TrigStatusRefused, '0, "START_REFUSED after CLEAR_REFUSED");
  u_device.u_apb.write(RegIntClear, TrigIntRefused);
  wait_program_end(watchdog_cycles);
  expect_trigger(TriggerKeyOff);
  expect_register(RegStatus, TrigStatusRefused, '0, "START_REFUSED at the end");
endtask

// ==========================================================================
// Disabled triggers
// ==========================================================================

task automatic trig_disabled();
  /*verilator no_inline_task*/
  trig_registers('0);
  pulse_key_on();
  pulse_key_off();
  u_device.u_apb.write(RegCtrl, CtrlSwStart);
  repeat (RefusedLatency) @(posedge clk);
  expect_register(RegStatus, TrigStatusRefused, TrigStatusRefused, "SW_START with SW disabled");
  expect_nothing_starts(3 * timer_period * TimerUnit, "all triggers disabled");
  expect_register(TrigRegOverrun, 32'hFFFF, '0, "OVERRUN with the timer disabled");

  u_device.u_apb.write(RegTrigEn, TrigEnSw | TrigEnKeyOff);
  pulse_key_on();
  expect_nothing_starts(1024, "key-on disabled");
  pulse_key_off();
  wait_program_end(watchdog_cycles);
  expect_trigger(TriggerKeyOff);
endtask

// ==========================================================================
// Triggers against timer expiries
// ==========================================================================

// Each round places a key-off rise or the end of a CTRL.SW_START write at an
// offset from one expiry. Whichever order the block sees, exactly one program
// runs. A key-off program, or a software program, leaves the expiry counted
// as an overrun. A timer program ignores the key-off and refuses the
// software start.
localparam int signed CollideFirstOffset = -8;

task automatic trig_collide();
  /*verilator no_inline_task*/
  logic        [31:0] data;
  logic        [31:0] overrun_start;
  longint             expiry;
  longint             period;
  int signed          offset;
  int unsigned        trigger;
  int unsigned        events;
  int unsigned        overruns;
  bit                 software;
  bit                 refused;
  int unsigned        timer_wins  [2];
  int unsigned        other_wins  [2];

  // The first expiry must come after the quiet period that follows reset
  while (cycle < 2 * TimerUnit) @(posedge clk);
  period = longint'(timer_period) * TimerUnit;
  timer_wins = '{0, 0};
  other_wins = '{0, 0};
  trig_registers(TrigEnSw | TrigEnKeyOff | TrigEnTimer);
  for (int round = 0; round < 2 * collide_offsets; round++) begin
    software = round >= collide_offsets;
    offset = CollideFirstOffset + round % collide_offsets;
    expiry = timer_enable_cycle + period * (round + 1);
    u_device.u_apb.read(TrigRegOverrun, overrun_start);
    events = u_device.u_fc.events.size();
    if (cycle + 8 > expiry + offset)
      fail($sformatf("collide round %0d: set-up ran past the expiry at %0d", round, expiry));

    if (software) begin
      while (cycle + 2 < expiry + offset) @(posedge clk);
      u_device.u_apb.write(RegCtrl, CtrlSwStart);
      @(posedge clk);
      offset = sw_start_cycle - expiry;
    end else begin
      while (cycle < expiry + offset) @(posedge clk);
      u_device.key_off <= 1'b1;
      repeat (8) @(posedge clk);
      u_device.key_off <= 1'b0;
    end

    repeat (32) @(posedge clk);
    wait_idle(period);
    u_device.u_apb.read(RegStatus, data);
    trigger = (data >> TriggerLsb) & 3;
    refused = data[8];
    u_device.u_apb.read(TrigRegOverrun, overruns);
    overruns = overruns - overrun_start;
    $display("collide round %0d: %s at offset %0d, program trigger %0d, overruns %0d, refused %0b",
             round, software ? "SW_START" : "key_off", offset, trigger, overruns, refused);

    if (u_device.u_fc.events.size() != events + 1)
      fail($sformatf("collide round %0d: %0d sessions reported, expected 1", round,
                     u_device.u_fc.events.size() - events));
    if (trigger == TriggerTimer) begin
      timer_wins[software]++;
      if (overruns != 0 || refused != software)
        fail($sformatf("collide round %0d: timer program with %0d overruns, refused %0b", round,
                       overruns, refused));
    end else begin
      other_wins[software]++;
      if (trigger != (software ? TriggerSw : TriggerKeyOff) || overruns != 1 || refused)
        fail($sformatf("collide round %0d: trigger %0d with %0d overruns, refused %0b", round,
                       trigger, overruns, refused));
    end
    if (cycle >= expiry + period - 64)
      fail($sformatf("collide round %0d: program ran into the next expiry", round));
    u_device.u_apb.write(RegCtrl, TrigCtrlClearRefused);
  end
  u_device.u_apb.write(RegTrigEn, '0);

  $display("MEASURE collide key_off timer_first=%0d key_first=%0d sw timer_first=%0d sw_first=%0d",
           timer_wins[0], other_wins[0], timer_wins[1], other_wins[1]);
  for (int k = 0; k < 2; k++) begin
    if (timer_wins[k] == 0 || other_wins[k] == 0)
      fail($sformatf("collide: the %s sweep never straddled the expiry", k ? "software" : "key-off"));
  end
endtask

// ==========================================================================
// Periodic in-run test
// ==========================================================================

// Trigger to release, in cycles. Each program tests one domain, and the
// measurement is split at port events.
typedef struct {
  int unsigned domain;
  longint      trigger;
  longint      first_read;
  longint      iso_rise;
  longint      scan_start;
  longint      scan_end;
  longint      rst_rise;
  longint      rst_fall;
  longint      released;
  longint      function_back;
} inrun_times_t;

inrun_times_t inrun_times[InrunRuns];

task automatic inrun_observe(input int unsigned run, input int unsigned d);
  /*verilator no_inline_task*/
  inrun_times[run].domain = d;
  do @(posedge clk); while (!u_device.dom_iso_req[d]);
  inrun_times[run].iso_rise = cycle;
  inrun_times[run].first_read = first_read_cycle;
  do @(posedge clk); while (u_device.dom_clk_en[d]);
  inrun_times[run].scan_start = cycle;
  do begin
    @(posedge clk);
    if (!u_device.dom_clk_en[d]) inrun_times[run].scan_end = cycle + 1;
  end while (!u_device.dom_rst_req[d]);
  inrun_times[run].rst_rise = cycle;
  do @(posedge clk); while (u_device.dom_rst_req[d]);
  inrun_times[run].rst_fall = cycle;
  do @(posedge clk); while (u_device.dom_iso_req[d]);
  inrun_times[run].released = cycle;
  do @(posedge clk); while (u_device.dom_iso_ack[d]);
  inrun_times[run].function_back = cycle;
endtask

// Figure of the in-run test and its formula. The scan is exact. Every
// handshake edge takes the responder's delay plus one cycle, two synchronizer
// cycles and one state register. The isolation adds the status register and
// the sequencer's two-cycle start, and the endpoint may take one more cycle.
// The start has no cycle count in the specification, so it is bounded below
// by its reads and ring words and above by what is left of the period.
task automatic inrun_check_latency(input int unsigned run);
  /*verilator no_inline_task*/
  inrun_times_t t;
  int unsigned  s;
  int unsigned  l;
  int unsigned  p;
  int unsigned  d;
  longint       scan;
  longint       iso_lo;
  longint       iso_hi;
  longint       edge_lo;
  longint       edge_hi;
  longint       start_lo;
  longint       start_hi;
  longint       total;
  longint       total_lo;
  longint       total_hi;
  longint       drain_hi;

  t = inrun_times[run];
  d = t.domain;
  s = trig_settle;
  l = u_device.plant_chain_len;
  p = session_patterns[domain_sessions[d][0]];

  scan = (s > 1 ? s : 1) + longint'(p + 1) * l + longint'(p) * (2 + 2 * s) + s;
  scan = los_scan_cycles(d, scan);
  iso_lo = u_device.iso_delay[d] + 1 + 6;
  iso_hi = iso_lo + 1;
  edge_lo = u_device.rst_delay[d] + 1 + 3;
  edge_hi = edge_lo;
  drain_hi = 16;

  // Descriptor and mask bursts of 8 beats in series, then the mask write, two
  // preloads and START on the ring (18 + 7 + 7 + 3 words) and the hops to
  // node d. The configuration write overlaps the mask read.
  start_lo = 2 * (u_device.u_mem.latency_min + 8) + 35 + d + 1;
  start_hi = longint'(timer_period) * TimerUnit - (iso_hi + scan + drain_hi + 2 * edge_hi);

  total = t.released - t.trigger;
  total_lo = start_lo + iso_lo + scan + 2 + 2 * edge_lo;
  total_hi = start_hi + iso_hi + scan + drain_hi + 2 * edge_hi;
  $display("MEASURE inrun run=%0d domain=%0d trigger_to_release=%0d formula=%0d..%0d", run, d,
           total, total_lo, total_hi);
  $display("MEASURE inrun run=%0d first_read=%0d", run, t.first_read - t.trigger);
  $display("MEASURE inrun run=%0d start=%0d isolate=%0d scan=%0d drain=%0d reset=%0d %s", run,
           t.iso_rise - t.trigger, t.scan_start - t.iso_rise, t.scan_end - t.scan_start,
           t.rst_rise - t.scan_end, t.rst_fall - t.rst_rise, $sformatf(
           "release=%0d to_function=%0d", t.released - t.rst_fall, t.function_back - t.trigger));

  if (t.first_read <= t.trigger || t.first_read > t.trigger + StartReadLatency)
    fail($sformatf("inrun run %0d: first read at cycle %0d, expiry at %0d", run, t.first_read,
                   t.trigger));
  if (t.scan_end - t.scan_start != scan)
    fail($sformatf("inrun run %0d: scan of %0d cycles, formula %0d", run,
                   t.scan_end - t.scan_start, scan));
  if (t.scan_start - t.iso_rise < iso_lo || t.scan_start - t.iso_rise > iso_hi)
    fail($sformatf("inrun run %0d: isolation to first shift %0d cycles, formula %0d to %0d", run,
                   t.scan_start - t.iso_rise, iso_lo, iso_hi));
  if (t.rst_rise - t.scan_end < 2 || t.rst_rise - t.scan_end > drain_hi)
    fail($sformatf("inrun run %0d: scan end to reset request %0d cycles, formula 2 to %0d", run,
                   t.rst_rise - t.scan_end, drain_hi));
  if (t.rst_fall - t.rst_rise < edge_lo || t.rst_fall - t.rst_rise > edge_hi ||
      t.released - t.rst_fall < edge_lo || t.released - t.rst_fall > edge_hi)
    fail($sformatf("inrun run %0d: reset %0d and release %0d cycles, formula %0d to %0d", run,
                   t.rst_fall - t.rst_rise, t.released - t.rst_fall, edge_lo, edge_hi));
  if (total < total_lo || total > total_hi)
    fail($sformatf("inrun run %0d: trigger to release %0d cycles, formula %0d to %0d", run, total,
                   total_lo, total_hi));
endtask

// Two programs per domain on consecutive timer periods. The base of the next
// domain is written once the second program of a domain has started, and the
// timer is switched off once the last one has.
task automatic trig_inrun_periodic();
  int unsigned d;
  longint      period;

  period = longint'(timer_period) * TimerUnit;
  inrun_pass_only = 1'b1;
  inrun_check = 1'b1;
  inrun_tested = 1;
  trig_registers(TrigEnTimer);
  for (int run = 0; run < InrunRuns; run++) begin
    d = run / 2;
    inrun_tested = 1 << d;
    inrun_times[run].trigger = timer_enable_cycle + period * (run + 1);
    first_read_cycle = -1;
    inrun_observe(run, d);
    if (inrun_times[run].iso_rise > inrun_times[run].trigger + period)
      fail($sformatf("inrun run %0d: domain %0d isolated after the next expiry", run, d));
    if (run % 2 == 1 && run + 1 < InrunRuns) u_device.u_apb.write(TrigRegBaseTimer, trig_base[d+1]);
    if (run + 1 == InrunRuns) u_device.u_apb.write(RegTrigEn, '0);
    wait_idle(period);
    if (cycle >= inrun_times[run].trigger + period)
      fail($sformatf("inrun run %0d: program not ended within its timer period", run));
    inrun_check_latency(run);
  end
  expect_trigger(TriggerTimer);
  expect_register(TrigRegOverrun, 32'hFFFF, '0, "in-run OVERRUN");
  inrun_check = 1'b0;
endtask

// ==========================================================================
// Unlock attempts during an in-field session
// ==========================================================================

// Expected response to a challenge. It is the only place that computes it.
task automatic trig_expected_response(input logic [63:0] challenge, output logic [63:0] response);
  /*verilator no_inline_task*/
  model_response(challenge, 0, response);
endtask

task automatic trig_unlock_attempt(input bit correct, output logic [7:0] status);
  /*verilator no_inline_task*/
  logic [79:0] captured;
  logic [63:0] response;
  bit          ready;

  ready = 1'b0;
  u_device.u_jtag.load_ir(IrChallenge);
  for (int k = 0; k < 20 && !ready; k++) begin
    u_device.u_jtag.idle(10);
    u_device.u_jtag.shift_dr(ChallengeLength, '0, captured);
    ready = captured[64];
  end
  if (!ready) fail("inrun_unlock: challenge never ready");
  else if (!(captured[63:0] inside {u_device.trng_taken}))
    fail($sformatf("inrun_unlock: challenge 0x%016h is no TRNG word", captured[63:0]));
  trig_expected_response(captured[63:0], response);
  response = response ^ 64'(!correct);
  scan_dr(IrResponse, ResponseLength, 80'(response), captured);
  unlock_status(status);
  $display("inrun_unlock: %s response at cycle %0d, UNLOCK_STATUS 0x%02h, domain 1 pattern %0d",
           correct ? "right" : "wrong", cycle, status, gen_domain_patterns(1));
endtask

// The session must still be shifting after each step
task automatic expect_session_running(input int unsigned d, input string step);
  /*verilator no_inline_task*/
  int unsigned patterns;

  patterns = session_patterns[domain_sessions[d][0]];
  if (!u_device.dom_iso_req[d] || gen_domain_patterns(d) == 0 || gen_domain_patterns(d) >= patterns)
    fail($sformatf("inrun_unlock %s: domain %0d not in mid-session (pattern %0d of %0d)", step, d,
                   gen_domain_patterns(d), patterns));
endtask

task automatic trig_inrun_unlock();
  /*verilator no_inline_task*/
  logic   [ 7:0] status;
  logic   [50:0] result;
  longint        starts_before;
  int unsigned   d;

  d = 1;
  auth_start();
  inrun_pass_only = 1'b1;
  inrun_check = 1'b1;
  inrun_tested = 1 << d;
  trig_registers(TrigEnTimer);
  wait (u_device.dom_iso_req[d]);
  u_device.u_apb.write(RegTrigEn, '0);
  wait_shifting(d, 2);
  $display("inrun_unlock: domain %0d shifting at cycle %0d", d, cycle);

  trig_unlock_attempt(1'b0, status);
  expect_status(status, 1'b0, 1'b0, 1, "wrong response during the session");
  expect_session_running(d, "after the wrong response");

  trig_unlock_attempt(1'b1, status);
  expect_status(status, 1'b1, 1'b0, 1, "right response during the session");
  check_auth_register(1'b1, 1'b0, 1, "unlocked during the session");
  expect_session_running(d, "after the right response");

  // A START of the tester to the endpoint under test
  starts_before = start_headers[d];
  ring_access(1'b1, d, EpCtrl, {16'h0, TesterTag, 8'h01}, result);
  if (!result[RingRefusedBit]) fail("inrun_unlock: ring write during the session not refused");
  if (start_headers[d] != starts_before) fail("inrun_unlock: refused ring write reached the ring");
  expect_session_running(d, "after the refused ring write");
  $display("inrun_unlock: ring write refused at cycle %0d, domain %0d pattern %0d", cycle, d,
           gen_domain_patterns(d));

  wait_idle(watchdog_cycles);
  inrun_check = 1'b0;
  expect_trigger(TriggerTimer);
  expect_register(TrigRegOverrun, 32'hFFFF, '0, "inrun_unlock OVERRUN");

  ring_access(1'b0, d, EpId, '0, result);
  if (result[RingRefusedBit] || result[RingLinkErrorBit] || result[47:32] != 0 ||
      result[31:0] != 32'h4A4C_0001)
    fail($sformatf("inrun_unlock: EP_ID read after the program gives 0x%013h", result));
  check_auth_register(1'b1, 1'b0, 1, "after the program");
  if (key_leaks != 0) fail($sformatf("inrun_unlock: key slice seen %0d times", key_leaks));
endtask

// ==========================================================================
// Dispatch
// ==========================================================================

task automatic trig_sequence();
  case (trig_mode)
    1: trig_keyon_base();
    2: trig_keyon_abort();
    3: trig_timer_overrun();
    4: trig_sw_refused();
    5: trig_disabled();
    6: trig_inrun_periodic();
    7: trig_inrun_unlock();
    8: trig_collide();
    default: fail($sformatf("unknown trigger mode %0d", trig_mode));
  endcase
  if (u_inrun.errors != 0) fail($sformatf("%0d in-run monitor assertion failures", u_inrun.errors));
endtask
