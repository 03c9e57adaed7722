// ============================================================================
// tb_top_los.svh
// Launch-on-shift sequence checks and directed stimulus
// ============================================================================

// ==========================================================================
// Case kinds and settings
// ==========================================================================

localparam int unsigned LosNone = 0;
localparam int unsigned LosAbortLaunch = 1;
localparam int unsigned LosAbortCapture = 2;
localparam int unsigned LosSkips = 3;

localparam logic [11:0] RegScanEnOneCycle = 12'h0B8;
localparam logic [11:0] RegLaunchSkips = 12'h0BC;
localparam logic [15:0] RespScanEn = 16'h0006;
localparam logic [ 7:0] LosTesterTag = 8'h5A;
localparam int unsigned LosEpCfg0LaunchBit = 22;

localparam int unsigned LosOff = 0;
localparam int unsigned LosLead = 1;
localparam int unsigned LosShift = 2;
localparam int unsigned LosSettle = 3;
localparam int unsigned LosEnd = 4;
localparam int unsigned LosStop = 5;

int unsigned los_kind = LosNone;
int unsigned los_option[NumFields];
bit          los_stall_check = 1'b0;
int unsigned los_host_figure = 0;
int unsigned los_return_figure = 0;
int unsigned los_wait_domains = 0;
int unsigned los_expect_skips = 0;
int unsigned los_expect_one_cycle = 4'hF;
bit          los_registers = 1'b0;

// Shape of each LOS session, by domain and isolation count
int unsigned los_length_of[int unsigned];
int unsigned los_divider_of[int unsigned];
int unsigned los_settle_of[int unsigned];
int unsigned los_patterns_of[int unsigned];

function automatic bit los_setting(input string key, input logic [63:0] field[NumFields]);
  int unsigned key_index;

  case (key)
    "los_session": begin
      key_index = field[0] * 65536 + field[1];
      los_length_of[key_index] = field[2];
      los_divider_of[key_index] = field[3];
      los_settle_of[key_index] = field[4];
      los_patterns_of[key_index] = field[5];
    end
    "los_case": begin
      los_kind = field[0];
      for (int k = 0; k < NumFields; k++) los_option[k] = field[k];
    end
    "los_stall_check": los_stall_check = 1'b1;
    "los_unavailable": begin
      $display("TEST FAILED: the reference model gave no LOS case");
      $fatal(1, "no LOS case");
    end
    "los_link_figures": begin
      los_host_figure   = field[0];
      los_return_figure = field[1];
    end
    "los_wait": los_wait_domains |= 1 << field[0];
    "los_hold": begin
      logic [31:0] low;
      logic [31:0] high;

      if (!region_of(label_of_seeds(field[0]), low, high)) return 1'b0;
      u_device.u_mem.hold_enable = 1'b1;
      u_device.u_mem.hold_low    = low + 32'(field[1]) * 16;
      u_device.u_mem.hold_high   = high;
      u_device.u_mem.hold_cycles = field[2];
    end
    "los_registers": begin
      los_registers        = 1'b1;
      los_expect_skips     = field[0];
      los_expect_one_cycle = field[1];
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

function automatic string label_of_seeds(input int unsigned entry);
  return $sformatf("seeds_%0d", entry);
endfunction

// ==========================================================================
// Sequence monitor
// ==========================================================================

// Every LOS session of the case is followed cycle by cycle at the ports:
// lead-in, shift pulses every D cycles, the launch pulse, the capture pulse
// one cycle later as the only cycle with scan enable low, the trailing
// settle, and waits only after it.
int unsigned los_state        [NumDomains];
bit          los_active       [NumDomains];
int unsigned los_isolations   [NumDomains];
int unsigned los_length       [NumDomains];
int unsigned los_divider      [NumDomains];
int unsigned los_settle       [NumDomains];
int unsigned los_patterns     [NumDomains];
int unsigned los_captures     [NumDomains];
int unsigned los_phase        [NumDomains];
int unsigned los_count        [NumDomains];
longint      los_phase_start  [NumDomains];
longint      los_last_launch  [NumDomains];
longint      los_pattern_waits[NumDomains];
longint      los_waits        [NumDomains];
longint      los_wait_max     [NumDomains];
longint      los_intervals    [NumDomains];
longint      los_time         [NumDomains];
longint      los_total        [NumDomains];
int unsigned los_errors       [NumDomains];
bit          los_abort_armed  [NumDomains];
longint      los_abort_effect [NumDomains];
logic        [NumDomains-1:0] los_iso_q;

// Cover point strobes, one cycle each
bit          los_cover_wait;
bit          los_cover_settle0;
bit          los_cover_divider;
bit          los_cover_abort;

// Cycles from the first to the last cycle with the clock enable low of a
// LOS session of domain d without waits, or the given LOC figure
function automatic longint los_scan_cycles(input int unsigned d, input longint loc_cycles);
  int unsigned key_index;
  longint      shift;

  key_index = d * 65536;
  if (!los_length_of.exists(key_index)) return loc_cycles;
  shift = longint'(los_length_of[key_index] - 1) * los_divider_of[key_index];
  return (los_settle_of[key_index] > 1 ? los_settle_of[key_index] : 1) +
      longint'(los_patterns_of[key_index]) * (shift + 2 + los_settle_of[key_index]) + shift + 1 +
      los_settle_of[key_index];
endfunction

// Chain length of a LOS session for the domain monitor, 0 for LOC
function automatic int unsigned los_session_length(input int unsigned key_index);
  return los_length_of.exists(key_index) ? los_length_of[key_index] : 0;
endfunction

function automatic int unsigned los_pattern_count(input int unsigned d, input int unsigned count);
  return los_active[d] ? los_captures[d] : count;
endfunction

task automatic los_error(input int unsigned d, input string reason);
  /*verilator no_inline_task*/
  los_errors[d]++;
  fail($sformatf("LOS domain %0d phase %0d at cycle %0d: %s", d, los_phase[d], cycle, reason));
  los_state[d] = LosStop;
endtask

// A cycle that leaves the schedule after an abort is its first effect
task automatic los_deviation(input int unsigned d, input bit clk_en, input bit scan_en,
                             input string reason);
  /*verilator no_inline_task*/
  if (los_abort_armed[d] && clk_en && !scan_en) begin
    los_abort_effect[d] = cycle;
    los_cover_abort = 1'b1;
    los_state[d] = LosStop;
  end else begin
    los_error(d, $sformatf("%s (clk_en %0b, scan_en %0b)", reason, clk_en, scan_en));
  end
endtask

task automatic los_pattern_end(input int unsigned d);
  /*verilator no_inline_task*/
  longint interval;
  longint expected;

  interval = cycle - los_phase_start[d];
  expected = longint'(u_device.monitor_cycles[d]);
  los_intervals[d]++;
  los_time[d] = interval - los_pattern_waits[d];
  if (interval - los_pattern_waits[d] != expected)
    los_error(d, $sformatf(
              "pattern time %0d with %0d wait cycles, model %0d",
              interval,
              los_pattern_waits[d],
              expected
              ));
  if (los_pattern_waits[d] > los_wait_max[d]) los_wait_max[d] = los_pattern_waits[d];
endtask

always @(posedge clk) begin
  los_cover_wait    = 1'b0;
  los_cover_settle0 = 1'b0;
  los_cover_divider = 1'b0;
  los_cover_abort   = 1'b0;
  for (int d = 0; d < NumDomains; d++) begin
    automatic bit clk_en = u_device.dom_clk_en[d];
    automatic bit scan_en = u_device.dom_scan_en[d];
    automatic int unsigned key_index = d * 65536 + los_isolations[d];
    automatic longint offset = cycle - los_phase_start[d];
    automatic longint last = longint'(los_length[d] - 1) * los_divider[d];

    los_iso_q[d] <= u_device.dom_iso_req[d];
    if (!por_n || !u_device.dom_iso_req[d]) begin
      if (los_state[d] != LosOff && los_state[d] != LosStop && por_n)
        los_error(d, "isolation released in mid-session");
      los_state[d]  = LosOff;
      los_active[d] = 1'b0;
      los_abort_armed[d] = 1'b0;
    end else if (!los_iso_q[d]) begin
      // Session start, the same edge as begin_session
      los_active[d] = los_length_of.exists(key_index);
      if (los_active[d]) begin
        los_length[d]   = los_length_of[key_index];
        los_divider[d]  = los_divider_of[key_index];
        los_settle[d]   = los_settle_of[key_index];
        los_patterns[d] = los_patterns_of[key_index];
        los_captures[d] = 0;
        los_phase[d]    = 0;
        los_count[d]    = 0;
        los_state[d]    = LosLead;
      end
      los_isolations[d]++;
    end else if (!rst_n || !u_device.dom_pwr_on[d] ||
                 (u_device.dom_rst_req[d] && !los_abort_armed[d])) begin
      // An abort goes straight to the reset handshake, so an armed abort keeps
      // the checks through it
      if (los_state[d] != LosOff) los_state[d] = LosStop;
    end else begin
      case (los_state[d])
        LosLead: begin
          if (!clk_en && scan_en) begin
            los_count[d]++;
          end else if (clk_en && scan_en) begin
            if (los_count[d] < (los_settle[d] > 0 ? los_settle[d] : 1))
              los_error(d, $sformatf("lead-in of %0d cycles", los_count[d]));
            los_state[d] = LosShift;
            los_phase_start[d] = cycle;
            los_pattern_waits[d] = 0;
          end else if (clk_en && !scan_en && los_count[d] == 0) begin
            // outside-test values until the lead-in
          end else begin
            los_deviation(d, clk_en, scan_en, "lead-in broken");
          end
        end
        LosShift: begin
          if (offset <= last) begin
            if (!scan_en || clk_en != (offset % los_divider[d] == 0))
              los_deviation(d, clk_en, scan_en, $sformatf("shift cycle %0d", offset));
          end else if (los_phase[d] < los_patterns[d]) begin
            if (clk_en && !scan_en) begin
              los_last_launch[d] = cycle - 1;
              if (los_divider[d] > 1) los_cover_divider = 1'b1;
              los_captures[d]++;
              los_total[d]++;
              los_state[d] = LosSettle;
              los_count[d] = 0;
            end else begin
              los_deviation(d, clk_en, scan_en, "no capture pulse one cycle after the launch");
            end
          end else if (los_settle[d] == 0) begin
            if (clk_en && !scan_en) los_state[d] = LosOff;
            else los_deviation(d, clk_en, scan_en, "end of the unload phase");
          end else begin
            if (!clk_en && !scan_en) begin
              los_count[d] = 1;
              los_state[d] = LosEnd;
            end else begin
              los_deviation(d, clk_en, scan_en, "end of the unload phase");
            end
          end
        end
        LosSettle: begin
          if (!clk_en && scan_en) begin
            los_count[d]++;
            if (los_count[d] > los_settle[d]) begin
              los_pattern_waits[d]++;
              los_waits[d]++;
              los_cover_wait = 1'b1;
            end
          end else if (clk_en && scan_en) begin
            if (los_count[d] < los_settle[d])
              los_error(d, $sformatf("trailing settle of %0d cycles", los_count[d]));
            los_pattern_end(d);
            if (los_settle[d] == 0) los_cover_settle0 = 1'b1;
            los_phase[d]++;
            los_state[d] = LosShift;
            los_phase_start[d] = cycle;
            los_pattern_waits[d] = 0;
          end else begin
            los_deviation(d, clk_en, scan_en, "trailing settle or wait");
          end
        end
        LosEnd: begin
          if (!clk_en && !scan_en && los_count[d] < los_settle[d]) los_count[d]++;
          else if (clk_en && !scan_en && los_count[d] == los_settle[d]) los_state[d] = LosOff;
          else los_deviation(d, clk_en, scan_en, "final settle");
        end
        LosStop: begin
          // After an abort only the reset and release path follows
          if (los_abort_armed[d] && los_abort_effect[d] != 0 && (!clk_en || scan_en))
            los_error(d, "clock enable low or scan enable high after the abort");
        end
        default: ;
      endcase
    end
  end
end

initial begin
  for (int d = 0; d < NumDomains; d++) begin
    los_state[d] = LosOff;
    los_active[d] = 1'b0;
    los_isolations[d] = 0;
    los_waits[d] = 0;
    los_wait_max[d] = 0;
    los_intervals[d] = 0;
    los_time[d] = 0;
    los_total[d] = 0;
    los_errors[d] = 0;
    los_abort_armed[d] = 1'b0;
    los_abort_effect[d] = 0;
  end
end

// ==========================================================================
// Abort in the launch or the capture cycle
// ==========================================================================

// The latency from abort_req to the first cycle with the abort values at
// the ports is measured on a first run, aborted in mid-shift at D = 1 where
// every cycle is a shift pulse. The second run is aborted so that the
// endpoint sees the abort in the launch or the capture cycle, and the third
// runs to its end. Options: domain, pattern of the timed abort.
longint los_abort_latency;

task automatic los_abort_run(input int unsigned run, input bit timed);
  /*verilator no_inline_task*/
  int unsigned d;
  longint      launch;
  longint      asserted;
  longint      target;

  d = los_option[1];
  program_registers();
  pulse_key_off();
  for (int k = 0; k < 20000 && (!los_active[d] || los_state[d] != LosShift); k++)
    @(posedge clk);
  if (!los_active[d] || los_state[d] != LosShift) begin
    fail($sformatf("los_abort: run %0d never shifted in LOS", run));
    return;
  end
  if (!timed) begin
    // mid-shift of phase 2, a shift pulse every cycle
    while (los_phase[d] < 2) @(posedge clk);
    repeat (los_length[d] / 2) @(posedge clk);
    if (los_state[d] != LosShift || los_divider[d] != 1)
      fail("los_abort: calibration run not in a shift phase at D = 1");
    los_abort_armed[d] = 1'b1;
    los_abort_effect[d] = 0;
    asserted = cycle;
    u_device.abort_req <= 1'b1;
    for (int k = 0; k < 200 && los_abort_effect[d] == 0; k++) @(posedge clk);
    if (los_abort_effect[d] == 0) begin
      fail("los_abort: the calibration abort never reached the ports");
      u_device.abort_req <= 1'b0;
      return;
    end
    // The effect shows in the first cycle after the endpoint sees the abort
    los_abort_latency = los_abort_effect[d] - asserted - 1;
    $display("los_abort: abort_req at cycle %0d, abort values from cycle %0d, latency %0d",
             asserted, los_abort_effect[d], los_abort_latency);
  end else begin
    for (int k = 0; k < 20000 && los_phase[d] < los_option[2]; k++) @(posedge clk);
    while (los_state[d] == LosSettle) @(posedge clk);
    if (los_state[d] != LosShift || los_phase[d] != los_option[2]) begin
      fail($sformatf("los_abort: phase %0d of the timed run never shifted", los_option[2]));
      return;
    end
    launch = los_phase_start[d] + longint'(los_length[d] - 1) * los_divider[d];
    target = (los_kind == LosAbortLaunch) ? launch : launch + 1;
    if (target - los_abort_latency <= cycle)
      fail($sformatf("los_abort: launch at cycle %0d too close for a latency of %0d", launch,
                     los_abort_latency));
    while (cycle < target - los_abort_latency) @(posedge clk);
    los_abort_armed[d] = 1'b1;
    los_abort_effect[d] = 0;
    u_device.abort_req <= 1'b1;
    for (int k = 0; k < 200 && los_abort_effect[d] == 0; k++) @(posedge clk);
    $display("los_abort: %s abort, launch at cycle %0d, abort values from cycle %0d",
             los_kind == LosAbortLaunch ? "launch-cycle" : "capture-cycle", launch,
             los_abort_effect[d]);
    // Either way the ports show the launch pulse, then clock enable high and
    // scan enable low to the end. The first cycle off the schedule is the
    // one after the capture pulse.
    if (los_abort_effect[d] != launch + 2)
      fail($sformatf("los_abort: first abort cycle %0d, expected %0d (launch %0d)",
                     los_abort_effect[d], launch + 2, launch));
    if (los_last_launch[d] != launch)
      fail($sformatf("los_abort: launch pulse of the aborted pattern at %0d, expected %0d",
                     los_last_launch[d], launch));
  end
  repeat (200) @(posedge clk);
  u_device.abort_req <= 1'b0;
  wait_program_end(watchdog_cycles);
  for (int k = 0; k < u_device.u_fc.events.size(); k++) begin
    if (u_device.u_fc.events[k].domain == d && u_device.u_fc.events[k].verdict == VerdictPass)
      fail($sformatf("los_abort: run %0d reported PASS", run));
  end
  repeat (50) @(posedge clk);
  if (u_device.dom_iso_req[d]) fail($sformatf("los_abort: domain %0d still isolated", d));
endtask

task automatic los_abort_case();
  /*verilator no_inline_task*/
  los_abort_run(0, 1'b0);
  los_abort_run(1, 1'b1);
  // The last run is left to the main sequence
endtask

// ==========================================================================
// Launch rule on a domain whose scan enable needs more than one cycle
// ==========================================================================

// Registers over APB after the program, then the same configuration and
// START over JTAG to the slow domain. Options: slow domain, patterns,
// chain length of the JTAG session.
task automatic los_skips_jtag();
  /*verilator no_inline_task*/
  logic [ 7:0] status;
  logic [50:0] result;
  logic [31:0] cfg0;
  int unsigned d;
  int unsigned isolations;

  d = los_option[1];
  unlock_attempt(1'b1, 1'b1, status);
  expect_status(status, 1'b1, 1'b0, 0, "unlock before the launch rule START");
  isolations = session_index[d];

  // LOS, then LOC with S = 0: each START refused, nothing started
  for (int mode = 0; mode < 2; mode++) begin
    cfg0 = los_cfg0(mode == 0, mode == 0 ? 1 : 0, los_option[3]);
    ring_access(1'b1, d, EpCfg0, cfg0, result);
    if (result[49:32] != 0)
      fail($sformatf("los_skips: EP_CFG0 0x%08h write gives 0x%013h", cfg0, result));
    ring_access(1'b1, d, EpCfg1, 32'h0001_0000 | los_option[2], result);
    if (result[49:32] != 0) fail($sformatf("los_skips: EP_CFG1 write gives 0x%013h", result));
    ring_access(1'b1, d, EpCfg2, 32'h0000_0010, result);
    if (result[49:32] != 0) fail($sformatf("los_skips: EP_CFG2 write gives 0x%013h", result));
    ring_access(1'b1, d, EpCtrl, {16'h0, LosTesterTag, 8'h01}, result);
    if (result[49:48] != 0 || result[47:32] != RespScanEn)
      fail($sformatf("los_skips: %s START gives 0x%013h, expected code 0x%04h",
                     mode == 0 ? "LOS" : "S = 0", result, RespScanEn));
    $display("los_skips: %s START over JTAG answered 0x%04h", mode == 0 ? "LOS" : "S = 0",
             result[47:32]);
    ring_access(1'b0, d, EpStatus, '0, result);
    if (result[31:24] == LosTesterTag || (result[23:21] != SESS_IDLE &&
                                          result[23:21] != SESS_ENDED))
      fail($sformatf("los_skips: EP_STATUS 0x%08h after a refused START", result[31:0]));
    repeat (100) @(posedge clk);
    if (u_device.dom_iso_req[d] || session_index[d] != isolations)
      fail("los_skips: a refused START isolated the domain");
  end

  // LOC with S = 1 is accepted
  cfg0 = los_cfg0(1'b0, 1, los_option[3]);
  ring_access(1'b1, d, EpCfg0, cfg0, result);
  if (result[49:32] != 0) fail($sformatf("los_skips: EP_CFG0 write gives 0x%013h", result));
  ring_access(1'b1, d, EpCtrl, {16'h0, LosTesterTag, 8'h01}, result);
  if (result[49:32] != 0) fail($sformatf("los_skips: LOC S = 1 START gives 0x%013h", result));
  ring_access(1'b0, d, EpStatus, '0, result);
  if (result[31:24] != LosTesterTag || result[23:21] == SESS_IDLE)
    fail($sformatf("los_skips: EP_STATUS 0x%08h after the LOC START", result[31:0]));
  for (int k = 0; k < 2000 && session_index[d] == isolations; k++) @(posedge clk);
  if (session_index[d] == isolations) fail("los_skips: LOC S = 1 START isolated no domain");
  $display("los_skips: LOC S = 1 START over JTAG accepted, EP_STATUS 0x%08h", result[31:0]);
endtask

function automatic logic [31:0] los_cfg0(input bit launch_shift, input int unsigned settle,
                                         input int unsigned length);
  ep_cfg0_t cfg0;

  cfg0 = '0;
  cfg0.reseed_interval = 1;
  cfg0.launch_shift = launch_shift;
  cfg0.settle = SettleW'(settle);
  cfg0.chain_len_m1 = ChainLenW'(length - 1);
  return 32'(cfg0);
endfunction

task automatic los_check_registers();
  /*verilator no_inline_task*/
  logic [31:0] data;

  if (!los_registers) return;
  u_device.u_apb.read(RegScanEnOneCycle, data);
  $display("MEASURE scan_en_one_cycle=0x%08h", data);
  if (data !== 32'(los_expect_one_cycle))
    fail($sformatf("SCAN_EN_ONE_CYCLE 0x%08h, expected 0x%08h", data, los_expect_one_cycle));
  u_device.u_apb.read(RegLaunchSkips, data);
  $display("MEASURE launch_skips=%0d", data);
  if (data !== 32'(los_expect_skips))
    fail($sformatf("LAUNCH_SKIPS 0x%08h, expected %0d", data, los_expect_skips));
endtask

// ==========================================================================
// Measures and end checks
// ==========================================================================

task automatic los_finish();
  /*verilator no_inline_task*/
  longint waits;
  longint patterns;

  los_check_registers();
  waits = 0;
  patterns = 0;
  for (int d = 0; d < NumDomains; d++) begin
    waits += los_waits[d];
    patterns += los_total[d];
    if (los_total[d] != 0 || los_wait_domains >> d & 1)
      $display("MEASURE los domain=%0d patterns=%0d pattern_cycles=%0d model=%0d %s", d,
               los_total[d], los_time[d], u_device.monitor_cycles[d],
               $sformatf("intervals=%0d wait_cycles=%0d max_wait=%0d", los_intervals[d],
                         los_waits[d], los_wait_max[d]));
    if ((los_wait_domains >> d & 1) && los_waits[d] == 0)
      fail($sformatf("domain %0d: no LOS pattern waited for its seed", d));
  end
  if (los_length_of.num() != 0 && patterns == 0) fail("no LOS pattern seen at the ports");
  if (los_stall_check && waits != 0)
    fail($sformatf("%0d LOS reseed stall cycles over %0d patterns, target 0", waits, patterns));

  if (los_host_figure != 0) begin
    real host;
    real back;

    host = link_cycles == 0 ? 0.0 : 100.0 * real'(link_words[0]) / real'(link_cycles);
    back = link_cycles == 0 ? 0.0 : 100.0 * real'(link_words[NumLinks-1]) / real'(link_cycles);
    $display("MEASURE los_link host_to_node0=%0.1f%% figure=%0.1f%% node3_to_host=%0.1f%% %s",
             host, real'(los_host_figure) / 10.0, back,
             $sformatf("figure_at_most=%0.1f%% cycles=%0d", real'(los_return_figure) / 10.0,
                       link_cycles));
    if (link_cycles < 200) fail($sformatf("LOS load window of %0d cycles only", link_cycles));
    if (back * 10.0 > real'(los_return_figure))
      fail($sformatf("node3-to-host load %0.1f%% above %0.1f%%", back,
                     real'(los_return_figure) / 10.0));
  end

  if (los_kind == LosSkips) begin
    auth_start();
    los_skips_jtag();
  end
endtask
