// ============================================================================
// tb_top_resets.svh
// Resets in mid-traffic and the scheduler's clean-up cases
// ============================================================================

// ==========================================================================
// Case kinds and settings
// ==========================================================================

localparam int unsigned ResetsNone = 0;
localparam int unsigned ResetsPor = 1;
localparam int unsigned ResetsRst = 2;
localparam int unsigned ResetsTrst = 3;
localparam int unsigned ResetsPwr = 4;
localparam int unsigned ResetsDrain = 5;
localparam int unsigned ResetsRelock = 6;
localparam int unsigned ResetsEarlyEnd = 7;
localparam int unsigned ResetsHandshake = 8;
localparam int unsigned ResetsUnlockPulse = 9;

localparam int unsigned VerdictError = 4;

localparam int unsigned RelockTrst = 0;
localparam int unsigned RelockWrongResponse = 1;

localparam logic [11:0] RegAlarmClear = 12'h094;
localparam logic [31:0] AlarmProgram = 32'h0000_0001;
localparam logic [31:0] AlarmPowerReturn = 32'h0000_0008;
localparam logic [31:0] IntPowerReturn = 32'h0000_0080;
localparam logic [31:0] BudgetReset = 32'h0000_03FF;
localparam logic [31:0] SpareBase = 32'h0001_2340;
localparam int unsigned ProgNone = 0;
localparam int unsigned ProgResultMask = 7;
localparam logic [3:0] IrCaptureValue = 4'b0001;
localparam int unsigned ChallengeReadyBit = 64;
localparam int unsigned SettleCycles = 4;
localparam int unsigned SyncWaitStates = 2;
localparam int unsigned RecoveryCycles = 20000;
localparam int unsigned RelockWait = 5000;
localparam int unsigned HandshakeAttempts = 20;

int unsigned resets_kind = ResetsNone;
int unsigned resets_domain;
int unsigned resets_pattern;
int unsigned resets_cycles;
int unsigned resets_option;

function automatic bit region_of(input string label, output logic [31:0] low,
                                 output logic [31:0] high);
  for (int r = 0; r < u_device.u_mem.num_regions; r++) begin
    if (u_device.u_mem.region_label[r] == label) begin
      low  = u_device.u_mem.region_low[r];
      high = u_device.u_mem.region_high[r];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Settings of these cases, called for every key that read_settings does not
// know. Tables are found by their region labels, which come first in the file.
function automatic bit resets_setting(input string key, input logic [63:0] field[NumFields]);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] unused;

  case (key)
    "reset_alone": begin
      resets_kind    = field[0];
      resets_domain  = field[1];
      resets_pattern = field[2];
      resets_cycles  = field[3];
    end
    "drain_pause": begin
      resets_kind             = ResetsDrain;
      u_device.u_mem.max_outstanding   = field[0];
      u_device.u_mem.pause_outstanding = field[0];
      u_device.u_mem.pause_cycles      = field[1];
      resets_cycles           = field[2];
      resets_option           = field[3];
    end
    "rst_handshake": begin
      resets_kind             = ResetsHandshake;
      u_device.u_mem.arready_percent = field[2];
      resets_option           = field[0];
      resets_cycles           = field[1];
    end
    "relock_idle": begin
      resets_kind   = ResetsRelock;
      resets_option = field[0];
    end
    "early_end": begin
      resets_kind       = ResetsEarlyEnd;
      resets_domain     = field[0];
      u_device.u_mem.hold_cycles = field[3];
      if (!region_of($sformatf("seeds_%0d", field[1]), low, high)) return 1'b0;
      u_device.u_mem.hold_enable = 1'b1;
      u_device.u_mem.hold_low    = low + 32'(field[2]) * 16;
      u_device.u_mem.hold_high   = high;
      if (!region_of($sformatf("seeds_%0d", field[1] + 1), low, unused)) return 1'b0;
      if (!region_of($sformatf("mask_%0d", field[1] + 1), unused, high)) return 1'b0;
      u_device.u_mem.release_low  = low;
      u_device.u_mem.release_high = high;
    end
    "unlock_pulse": begin
      resets_kind   = ResetsUnlockPulse;
      resets_cycles = field[0];
    end
    "slverr_entries": begin
      if (!region_of($sformatf("seeds_%0d", field[0]), low, high)) return 1'b0;
      u_device.u_mem.slverr_enable = 1'b1;
      u_device.u_mem.slverr_low    = low + 32'(field[1]) * 16;
      u_device.u_mem.slverr_high   = low + 32'(field[2] + 1) * 16 - 1;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ==========================================================================
// Port checks while a reset is asserted
// ==========================================================================

bit                           resets_active;
int unsigned                  resets_active_cycles;
logic        [NumDomains-1:0] resets_iso_at_assert;
logic        [NumDomains-1:0] resets_repair_at_assert;
int unsigned                  resets_port_errors;

task automatic resets_port_fail(input string reason);
  /*verilator no_inline_task*/
  resets_port_errors++;
  if (resets_port_errors <= 5) fail(reason);
  else if (resets_port_errors == 6) $display("resets: further port errors not shown");
endtask

// Resets assert asynchronously, so the checks start at the first edge. A
// power-down goes through the two-flop synchronizer of dom_pwr_on first.
always @(posedge clk) begin
  int unsigned d;

  d = resets_domain;
  if (resets_active) begin
    resets_active_cycles++;
    case (resets_kind)
      ResetsRst: begin
        if (u_device.apb_pready) resets_port_fail("rst_n: PREADY high");
        // The read port survives rst_n, and the memory model checks its rule
        if (u_device.fc_event_valid || u_device.fc_alarm || u_device.irq)
          resets_port_fail("rst_n: fault collector or irq high");
        if (u_device.dom_rst_req != '0)
          resets_port_fail($sformatf("rst_n: dom_rst_req %04b", u_device.dom_rst_req));

        // The cluster units enter the reset at the second edge, seen from the third
        if (resets_active_cycles > 2) begin
          if (u_device.dom_clk_en != '1)
            resets_port_fail($sformatf("rst_n: dom_clk_en %04b", u_device.dom_clk_en));
          if (u_device.dom_scan_en != '0)
            resets_port_fail($sformatf("rst_n: dom_scan_en %04b", u_device.dom_scan_en));
          if (u_device.dom_scan_in != '0) resets_port_fail("rst_n: dom_scan_in not zero");
          if (u_device.dom_mem_test_en != '0 || u_device.dom_mem_we != '0 ||
              u_device.dom_mem_re != '0 || u_device.dom_rep_shift != '0 ||
              u_device.dom_rep_update != '0)
            resets_port_fail("rst_n: memory or repair outputs active");
        end
        if (u_device.dom_repair_done != resets_repair_at_assert)
          resets_port_fail($sformatf(
                           "rst_n: dom_repair_done %04b, was %04b",
                           u_device.dom_repair_done,
                           resets_repair_at_assert
                           ));
        if (u_device.dom_iso_req != resets_iso_at_assert)
          resets_port_fail(
              $sformatf(
              "rst_n: dom_iso_req %04b, was %04b", u_device.dom_iso_req, resets_iso_at_assert));
        if (u_device.trng_ready) resets_port_fail("rst_n: trng_ready high");
      end
      ResetsPor: begin
        if (u_device.apb_prdata != '0 || u_device.apb_pready || u_device.apb_pslverr)
          resets_port_fail("por_n: APB outputs not at their reset values");
        if (u_device.axi_arvalid || u_device.axi_rready)
          resets_port_fail("por_n: ARVALID or RREADY high");
        if (u_device.jtag_tdo || u_device.jtag_tdo_en)
          resets_port_fail($sformatf(
                           "por_n: jtag_tdo %0b jtag_tdo_en %0b at edge %0d",
                           u_device.jtag_tdo,
                           u_device.jtag_tdo_en,
                           resets_active_cycles
                           ));
        if (u_device.trng_ready) resets_port_fail("por_n: trng_ready high");
        if (u_device.fc_event_valid || u_device.fc_event_domain != '0 ||
            u_device.fc_event_verdict != '0 || u_device.fc_alarm || u_device.irq)
          resets_port_fail("por_n: fault collector outputs or irq not zero");
        if (u_device.dom_scan_in != '0 || u_device.dom_scan_en != '0)
          resets_port_fail("por_n: scan outputs not zero");
        if (u_device.dom_clk_en != '1)
          resets_port_fail($sformatf("por_n: dom_clk_en %04b", u_device.dom_clk_en));
        if (u_device.dom_iso_req != '0 || u_device.dom_rst_req != '0)
          resets_port_fail(
              $sformatf(
              "por_n: dom_iso_req %04b dom_rst_req %04b", u_device.dom_iso_req, u_device.dom_rst_req
              ));
      end
      ResetsTrst: begin
        if (u_device.jtag_tdo_en) resets_port_fail("trst_n: jtag_tdo_en high");
      end
      ResetsPwr: begin
        if (resets_active_cycles > SettleCycles) begin
          if (!u_device.dom_clk_en[d] || u_device.dom_scan_en[d])
            resets_port_fail($sformatf(
                             "power-down: domain %0d clock enable %0b scan enable %0b",
                             d,
                             u_device.dom_clk_en[d],
                             u_device.dom_scan_en[d]
                             ));
          if (u_device.dom_iso_req[d] != resets_iso_at_assert[d])
            resets_port_fail($sformatf("power-down: dom_iso_req[%0d] changed", d));
        end
      end
      default: ;
    endcase
  end
end

// ==========================================================================
// SYNC ahead of the first request to each endpoint after a reset
// ==========================================================================

bit [NumDomains-1:0] sync_armed;
bit [NumDomains-1:0] sync_seen;

always @(posedge clk) begin
  pkt_hdr_t header;

  header = pkt_hdr_t'(link_flit[0].data);
  if (por_n && rst_n && link_flit[0].valid && link_flit[0].sop && header.dst < NumDomains &&
      !is_group_op(header.op) && sync_armed[header.dst] && !sync_seen[header.dst]) begin
    sync_seen[header.dst] <= 1'b1;
    if (header.op != OP_SYNC)
      fail($sformatf(
           "first packet to endpoint %0d after the reset has opcode %0d, not SYNC",
           header.dst,
           header.op
           ));
  end
end

// ==========================================================================
// JTAG scan cut by a reset
// ==========================================================================

bit                 tap_mid;
bit                 tap_done;
bit                 tap_cut;
logic        [79:0] tap_captured;
int unsigned        tap_enable_low;

// One CHALLENGE scan from Run-Test/Idle. A reset of the TAP stops it, with
// TMS held high until the release so that the TAP stays in Test-Logic-Reset.
task automatic resets_challenge_scan();
  /*verilator no_inline_task*/
  logic tdo;

  tap_mid = 1'b0;
  tap_done = 1'b0;
  tap_cut = 1'b0;
  tap_enable_low = 0;
  tap_captured = '0;
  u_device.u_jtag.step(1'b1, 1'b0, tdo);
  u_device.u_jtag.step(1'b0, 1'b0, tdo);
  u_device.u_jtag.step(1'b0, 1'b0, tdo);
  for (int k = 0; k < ChallengeLength; k++) begin
    if (resets_active && (resets_kind == ResetsPor || resets_kind == ResetsTrst)) begin
      tap_cut = 1'b1;
      break;
    end
    u_device.u_jtag.step(k == ChallengeLength - 1, 1'b0, tdo);
    if (!u_device.jtag_tdo_en) tap_enable_low++;
    tap_captured[k] = tdo;
    if (k == ChallengeLength / 2) tap_mid = 1'b1;
  end
  if (tap_cut) begin
    while (resets_active) u_device.u_jtag.step(1'b1, 1'b0, tdo);
  end else begin
    u_device.u_jtag.step(1'b1, 1'b0, tdo);
    u_device.u_jtag.step(1'b0, 1'b0, tdo);
  end
  tap_done = 1'b1;
endtask

// ==========================================================================
// Stimulus shared by the cases
// ==========================================================================

task automatic lock_out();
  /*verilator no_inline_task*/
  logic [7:0] status;

  for (int n = 1; n <= 3; n++) begin
    unlock_attempt(1'b0, 1'b1, status);
    expect_status(status, 1'b0, n == 3, n, $sformatf("wrong response %0d", n));
  end
  check_auth_register(1'b0, 1'b1, 3, "lockout");
endtask

task automatic request_challenge(output logic [79:0] captured);
  /*verilator no_inline_task*/
  u_device.u_jtag.load_ir(IrChallenge);
  for (int k = 0; k < 20; k++) begin
    u_device.u_jtag.idle(10);
    u_device.u_jtag.shift_dr(ChallengeLength, '0, captured);
    if (captured[ChallengeReadyBit]) break;
  end
endtask

task automatic wait_mid_shift(input int unsigned d, input string step);
  /*verilator no_inline_task*/
  // Start from the rising scan enable, because a level seen late in a shift
  // would leave the wait below in the capture pulses
  @(posedge u_device.dom_scan_en[d]);
  wait (u_device.dom_clk_en[d]);
  repeat (u_device.plant_chain_len / 2) @(posedge clk);
  if (!u_device.dom_scan_en[d]) fail($sformatf("%s: domain %0d not shifting", step, d));
endtask

task automatic wait_isolated(input logic [NumDomains-1:0] domains, input string step);
  /*verilator no_inline_task*/
  for (int k = 0; k < RecoveryCycles && (u_device.dom_iso_req & domains) != domains; k++)
    @(posedge clk);
  if ((u_device.dom_iso_req & domains) != domains)
    fail($sformatf(
         "%s: domains %04b not isolated, dom_iso_req %04b", step, domains, u_device.dom_iso_req));
endtask

// Every domain in the mask must be reset and then released
task automatic expect_recovery(input logic [NumDomains-1:0] domains,
                               input int unsigned reset_counts[NumDomains], input string step);
  /*verilator no_inline_task*/
  for (int d = 0; d < NumDomains; d++) begin
    if (!domains[d]) continue;
    for (int k = 0; k < RecoveryCycles && u_device.dom_iso_req[d]; k++) @(posedge clk);
    if (u_device.dom_iso_req[d]) fail($sformatf("%s: domain %0d still isolated", step, d));
    else if (u_device.responder_resets[d] == reset_counts[d])
      fail($sformatf("%s: domain %0d released with no reset", step, d));
  end
endtask

task automatic expect_events(input int unsigned verdicts[NumDomains], input string step);
  /*verilator no_inline_task*/
  for (int d = 0; d < NumDomains; d++) begin
    if (u_device.u_fc.count(d) != 1)
      fail($sformatf("%s: domain %0d has %0d events", step, d, u_device.u_fc.count(d)));
    else if (u_device.u_fc.verdict_of(d, 0) != verdicts[d])
      fail($sformatf(
           "%s: domain %0d verdict %s, expected %s",
           step,
           d,
           u_device.u_fc.verdict_name(
               u_device.u_fc.verdict_of(d, 0)
           ),
           u_device.u_fc.verdict_name(
               verdicts[d]
           )
           ));
  end
endtask

task automatic expect_program_result(input int unsigned result, input string step);
  /*verilator no_inline_task*/
  logic [31:0] data;

  u_device.u_apb.read(RegStatus, data);
  if ((data & StatusBusy) || ((data >> ProgResultLsb) & ProgResultMask) != result)
    fail($sformatf("%s: STATUS 0x%08h, expected idle with PROG_RESULT %0d", step, data, result));
endtask

// Program end, alarm and interrupt cleared before the next program. A
// power-down ends with a power return, which sets POWER_RETURN in both.
task automatic clear_program_end();
  /*verilator no_inline_task*/
  logic [31:0] data;

  if (resets_kind == ResetsPwr) begin
    u_device.u_apb.read(RegAlarmStatus, data);
    if (!(data & AlarmPowerReturn))
      fail($sformatf("ALARM_STATUS 0x%08h after a power return, POWER_RETURN not set", data));
    u_device.u_apb.read(RegIntStatus, data);
    if (!(data & IntPowerReturn))
      fail($sformatf("INT_STATUS 0x%08h after a power return, POWER_RETURN not set", data));
  end
  u_device.u_apb.write(RegAlarmClear, AlarmProgram | AlarmPowerReturn);
  u_device.u_apb.write(RegIntClear, IntProgEnd | IntPowerReturn);
  repeat (4) @(posedge clk);
  if (u_device.fc_alarm || u_device.irq)
    fail("fc_alarm or irq still high after ALARM_CLEAR and INT_CLEAR");
  u_device.u_fc.clear();
endtask

// The standard checks of the last program, then the end of the test
task automatic resets_finish();
  /*verilator no_inline_task*/
  check_verdicts();
  check_registers();
  check_fail_log();
  check_models();
  report_measures();
  los_finish();
  if (key_leaks != 0) fail($sformatf("key slice seen %0d times on a port", key_leaks));
  if (resets_port_errors != 0)
    $display("resets: %0d port errors during the reset", resets_port_errors);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask

// ==========================================================================
// One reset alone in mid-traffic
// ==========================================================================

// After the release, in its first cycle: APB write and read back
task automatic after_release_apb(input bit cleared);
  /*verilator no_inline_task*/
  logic   [31:0] data;
  logic   [31:0] written;
  longint        start;

  written = cleared ? program_base : SpareBase;
  start   = cycle;
  u_device.u_apb.write(cleared ? RegBaseKeyOff : RegBaseSw, written);
  $display("MEASURE first_apb_write_cycles=%0d", cycle - start);
  if (cycle - start > (cleared ? 1 + SyncWaitStates : 1))
    fail($sformatf("first APB write after the release took %0d cycles", cycle - start));
  u_device.u_apb.read(cleared ? RegBaseKeyOff : RegBaseSw, data);
  if (data !== (written & 32'hFFFF_FFC0))
    fail($sformatf("first APB access after the release reads 0x%08h, wrote 0x%08h", data, written));

  u_device.u_apb.read(RegTrigEn, data);
  if (data != (cleared ? 32'h0 : TrigEnKeyOff))
    fail($sformatf("TRIG_EN 0x%08h after the release", data));
  u_device.u_apb.read(RegBudget, data);
  if (data != (cleared ? BudgetReset : 32'(budget)))
    fail($sformatf("BUDGET 0x%08h after the release", data));
  u_device.u_apb.read(RegStatus, data);
  if (cleared && (data & StatusBusy || ((data >> ProgResultLsb) & ProgResultMask) != ProgNone))
    fail($sformatf("STATUS 0x%08h after the release, expected idle with no result", data));
  if (!cleared && !(data & StatusBusy))
    fail($sformatf("STATUS 0x%08h after the release, program no longer busy", data));
  check_auth_register(1'b0, resets_kind != ResetsPor, resets_kind == ResetsPor ? 0 : 3,
                      "after the release");
endtask

// After the release, in its first TCK cycle: instruction load, lock state,
// and an unlock that only works once por_n has ended the lockout
task automatic after_release_tap();
  /*verilator no_inline_task*/
  logic [79:0] captured;
  logic [ 7:0] status;
  logic        tdo;
  bit          tap_reset;
  bit          unlocks;

  tap_reset = resets_kind == ResetsPor || resets_kind == ResetsTrst;
  unlocks   = resets_kind == ResetsPor;
  wait (tap_done);
  if (tap_reset) begin
    // After por_n the tester gives five TCK with TMS high before its first
    // access, because the release reaches the TAP through a synchronizer
    if (resets_kind == ResetsPor) begin
      repeat (5) u_device.u_jtag.step(1'b1, 1'b0, tdo);
    end
    u_device.u_jtag.step(1'b0, 1'b0, tdo);
    u_device.u_jtag.shift_dr(32, '0, captured);
    if (captured[31:0] != IdCode)
      fail($sformatf("first DR scan after the release gives 0x%08h, not IDCODE", captured[31:0]));
  end
  u_device.u_jtag.scan(1'b1, 4, 80'(IrUnlockStatus), captured);
  if (captured[3:0] != IrCaptureValue)
    fail($sformatf("instruction load after the release captures %04b", captured[3:0]));
  unlock_status(status);
  expect_status(status, 1'b0, !unlocks, unlocks ? 0 : 3, "after the release");

  unlock_attempt(1'b1, unlocks, status);
  expect_status(status, unlocks, !unlocks, unlocks ? 0 : 3, "right response after the release");
  check_auth_register(unlocks, !unlocks, unlocks ? 0 : 3, "after the last attempt");
endtask

task automatic reset_alone();
  /*verilator no_inline_task*/
  logic        [          79:0] challenge;
  logic        [NumDomains-1:0] recovering;
  int unsigned                  reset_counts[NumDomains];
  int unsigned                  verdicts    [NumDomains];
  int unsigned                  d;
  bit                           cleared;
  logic        [          31:0] data;
  string                        name;

  d = resets_domain;
  cleared = resets_kind == ResetsPor || resets_kind == ResetsRst;
  case (resets_kind)
    ResetsPor: name = "por_n";
    ResetsRst: name = "rst_n";
    ResetsTrst: name = "trst_n";
    default: name = "power-down";
  endcase

  // Lockout, a challenge, then the program on all four domains
  auth_start();
  lock_out();
  request_challenge(challenge);
  $display("resets: challenge capture 0x%017h after the lockout", challenge[64:0]);
  program_registers();
  pulse_key_off();
  wait_isolated('1, name);
  while (gen_domain_patterns(d) < resets_pattern) @(posedge clk);

  // The reset in mid-shift of both the CHALLENGE scan and domain d
  fork
    resets_challenge_scan();
  join_none
  wait (tap_mid);
  wait_mid_shift(d, name);
  for (int k = 0; k < NumDomains; k++) reset_counts[k] = u_device.responder_resets[k];
  resets_iso_at_assert = u_device.dom_iso_req;
  resets_repair_at_assert = u_device.dom_repair_done;
  u_device.u_fc.clear();
  @(negedge clk);
  $display("resets: %s asserted at cycle %0d, domain %0d pattern %0d, JTAG shift under way", name,
           cycle, d, gen_domain_patterns(d));
  resets_active = 1'b1;
  case (resets_kind)
    ResetsPor: por_n = 1'b0;
    ResetsRst: rst_n = 1'b0;
    ResetsTrst: trst_n = 1'b0;
    default: u_device.dom_pwr_on[d] = 1'b0;
  endcase
  if (resets_kind == ResetsPwr) begin
    repeat (SettleCycles) @(posedge clk);
    sync_armed = NumDomains'(1) << d;
  end else if (resets_kind != ResetsTrst) begin
    sync_armed = '1;
  end
  if (resets_kind == ResetsTrst) begin
    u_device.u_apb.read(RegId, data);
    if (data !== IdValue) fail($sformatf("trst_n: ID reads 0x%08h during the reset", data));
  end
  repeat (resets_cycles) @(posedge clk);
  if (!tap_done && !tap_cut) fail("JTAG scan still shifting at the release");

  @(negedge clk);
  case (resets_kind)
    ResetsPor: por_n = 1'b1;
    ResetsRst: rst_n = 1'b1;
    ResetsTrst: trst_n = 1'b1;
    default: u_device.dom_pwr_on[d] = 1'b1;
  endcase
  resets_active = 1'b0;
  $display("resets: %s released at cycle %0d", name, cycle);

  // The scan went on through rst_n and the power-down
  if (!tap_cut) begin
    if (tap_enable_low != 0) fail($sformatf("jtag_tdo_en low in %0d shift cycles", tap_enable_low));
    if (tap_captured[64:0] != challenge[64:0])
      fail($sformatf(
           "CHALLENGE scan across the reset gives 0x%017h, expected 0x%017h",
           tap_captured[64:0],
           challenge[64:0]
           ));
  end else if (resets_kind != ResetsPor && resets_kind != ResetsTrst) begin
    fail("JTAG scan stopped by a reset that keeps the TAP");
  end

  // The isolation cut short by por_n ends with the responder's own reset, so
  // it is not counted against the domain resets.
  if (resets_kind == ResetsPor) begin
    for (int k = 0; k < NumDomains; k++) if (resets_iso_at_assert[k]) session_index[k]--;
  end

  case (resets_kind)
    ResetsRst: recovering = resets_iso_at_assert;
    ResetsPwr: recovering = NumDomains'(1) << d;
    default:   recovering = '0;
  endcase

  fork
    after_release_tap();
    expect_recovery(recovering, reset_counts, name);
    begin
      if (!cleared) begin
        fork
          pulse_key_off();
        join_none
      end
      after_release_apb(cleared);
      if (cleared) begin
        if (u_device.u_fc.events.size() != 0)
          fail(
              $sformatf(
              "%0d fault collector events for sessions cut by %s", u_device.u_fc.events.size(), name
              ));
        program_registers();
        pulse_key_off();
      end else begin
        for (int k = 0; k < NumDomains; k++) verdicts[k] = VerdictPass;
        if (resets_kind == ResetsPwr) verdicts[d] = VerdictError;
        wait_program_end(watchdog_cycles);
        expect_events(verdicts, {name, " program"});
        expect_program_result(resets_kind == ResetsPwr ? ProgFail : ProgPass, {name, " program"});
        repeat (500) @(posedge clk);
        u_device.u_apb.read(RegStatus, data);
        if (data & StatusBusy) fail("key-off during the program started a second program");
        clear_program_end();
        pulse_key_off();
      end
      wait_program_end(watchdog_cycles);
    end
  join
  for (int k = 0; k < NumDomains; k++) begin
    if (sync_armed[k] && !sync_seen[k])
      fail($sformatf("no packet to endpoint %0d after the reset", k));
  end
  repeat (50) @(posedge clk);
  resets_finish();
endtask

// ==========================================================================
// Read beats owed across rst_n
// ==========================================================================

// The memory pauses inside a burst with its outstanding limit reached, and
// rst_n pulses during the pause.
task automatic drain_after_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;

  program_registers();
  pulse_key_off();
  for (int k = 0; k < RecoveryCycles && !u_device.u_mem.paused; k++) @(posedge clk);
  if (!u_device.u_mem.paused) fail("drain: the memory never paused inside a burst");
  repeat (resets_cycles) @(posedge clk);
  if (!u_device.u_mem.paused) fail("drain: the pause ended before rst_n");

  @(negedge clk);
  $display("drain: rst_n asserted at cycle %0d with %0d bursts outstanding", cycle,
           u_device.u_mem.bursts - u_device.u_mem.bursts_done);
  rst_n = 1'b0;
  repeat (resets_option) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  if (u_device.u_mem.stale_total == 0) fail("drain: no beat owed at rst_n");
  for (int k = 0; k < u_device.u_fc.events.size(); k++) begin
    if (u_device.u_fc.events[k].verdict == VerdictPass)
      fail("drain: interrupted session reported PASS");
  end
  u_device.u_fc.clear();

  u_device.u_apb.write(RegBaseKeyOff, program_base);
  u_device.u_apb.read(RegBaseKeyOff, data);
  if (data !== (program_base & 32'hFFFF_FFC0))
    fail($sformatf("drain: BASE_KEY_OFF reads 0x%08h after the first access", data));
  program_registers();
  pulse_key_off();
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  if (u_device.u_mem.stale_beats != 0)
    fail($sformatf("drain: %0d owed beats never taken", u_device.u_mem.stale_beats));
  $display("MEASURE owed_beats=%0d drained_after=%0d first_read_after=%0d rready_edge=%0d",
           u_device.u_mem.stale_total,
           u_device.u_mem.stale_drained_cycle - u_device.u_mem.stale_reset_cycle,
           u_device.u_mem.first_read_after_reset - u_device.u_mem.stale_reset_cycle,
           u_device.u_mem.rready_delay);
  resets_finish();
endtask

// ==========================================================================
// rst_n in the cycle of an address handshake
// ==========================================================================

// rst_n falls in the cycle of an address handshake after the address has
// waited for ARREADY, so that another read is likely selected by then. The
// scheduler takes rst_n through its synchronizer, so that read must still be
// presented at edge 1 or 2, and the memory model checks that it is counted
// and drained like the others. The selection is not visible at the ports, so
// an attempt in which no read follows is repeated after the release.
task automatic reset_at_handshake();
  /*verilator no_inline_task*/
  int unsigned wait_cycles;
  int unsigned late_reads;
  int unsigned attempts;
  logic        valid_q;
  logic        ready_q;

  late_reads = 0;
  for (attempts = 1; attempts <= HandshakeAttempts && late_reads == 0; attempts++) begin
    program_registers();
    pulse_key_off();
    wait_cycles = 0;
    for (int k = 0; k < RecoveryCycles; k++) begin
      @(negedge clk);
      if (u_device.axi_arvalid && u_device.axi_arready && wait_cycles >= resets_option) break;
      wait_cycles = (u_device.axi_arvalid && !u_device.axi_arready) ? wait_cycles + 1 : 0;
    end
    if (!(u_device.axi_arvalid && u_device.axi_arready)) begin
      fail($sformatf("handshake: no address waited %0d cycles for ARREADY", resets_option));
      break;
    end

    $display("handshake: attempt %0d, rst_n asserted at cycle %0d, ARADDR 0x%08h taken at edge 1",
             attempts, cycle, u_device.axi_araddr);
    rst_n   = 1'b0;
    valid_q = u_device.axi_arvalid;
    ready_q = u_device.axi_arready;
    for (int edge_index = 1; edge_index <= 2; edge_index++) begin
      @(negedge clk);
      if (u_device.axi_arvalid && !(valid_q && !ready_q)) begin
        late_reads++;
        $display("handshake: ARADDR 0x%08h ARLEN %0d presented at edge %0d", u_device.axi_araddr,
                 u_device.axi_arlen, edge_index);
      end
      valid_q = u_device.axi_arvalid;
      ready_q = u_device.axi_arready;
    end
    repeat (resets_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int k = 0; k < u_device.u_fc.events.size(); k++) begin
      if (u_device.u_fc.events[k].verdict == VerdictPass)
        fail("handshake: interrupted session reported PASS");
    end
    u_device.u_fc.clear();
  end
  if (late_reads == 0)
    fail($sformatf("handshake: no read selected at the assertion in %0d attempts",
                   HandshakeAttempts));

  program_registers();
  pulse_key_off();
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  if (u_device.u_mem.stale_beats != 0)
    fail($sformatf("handshake: %0d owed beats never taken", u_device.u_mem.stale_beats));
  $display("MEASURE late_reads=%0d attempts=%0d", late_reads, attempts - 1);
  resets_finish();
endtask

// ==========================================================================
// Relock while no program runs
// ==========================================================================

longint relock_cycle;
longint release_cycle;

always @(posedge clk) if (iso_req_q[0] && !u_device.dom_iso_req[0]) release_cycle <= cycle;

task automatic relock_idle();
  /*verilator no_inline_task*/
  logic        [ 7:0] status;
  logic        [50:0] result;
  logic        [31:0] data;
  logic               tdo;
  int unsigned        reset_counts [NumDomains];
  longint             reads_before;

  auth_start();
  tester_session();
  wait_isolated(1, "relock");
  for (int k = 0; k < RelockWait && u_device.dom_iso_req[0]; k++) @(posedge clk);
  if (!u_device.dom_iso_req[0]) fail("relock: the tester session ended before the relock");
  for (int k = 0; k < NumDomains; k++) reset_counts[k] = u_device.responder_resets[k];
  relock_cycle = cycle;

  if (resets_option == RelockTrst) begin
    u_device.u_jtag.step(1'b1, 1'b0, tdo);
    @(negedge clk);
    trst_n = 1'b0;
    repeat (40) @(posedge clk);
    @(negedge clk);
    trst_n = 1'b1;
    u_device.u_jtag.step(1'b1, 1'b0, tdo);
    u_device.u_jtag.step(1'b0, 1'b0, tdo);
    $display("relock: trst_n pulse at cycle %0d", cycle);
  end else if (resets_option == RelockWrongResponse) begin
    unlock_attempt(1'b0, 1'b1, status);
    expect_status(status, 1'b0, 1'b0, 1, "wrong response");
  end else begin
    fail($sformatf("relock: unknown relock kind %0d", resets_option));
  end

  expect_recovery(1, reset_counts, "relock");
  if (release_cycle < relock_cycle) fail("relock: domain 0 released before the relock");
  $display("relock: domain 0 released at cycle %0d, relock started at cycle %0d", release_cycle,
           relock_cycle);
  u_device.u_apb.read(RegStatus, data);
  if (data & StatusBusy) fail("relock: a program runs after the relock");
  if (u_device.u_fc.events.size() != 0)
    fail("relock: fault collector event for the tester session");

  // Access is locked again: a ring request is refused without traffic
  reads_before = id_reads;
  ring_access(1'b0, 1, EpId, '0, result);
  if (!result[RingRefusedBit]) fail("relock: ring access after the relock not refused");
  if (id_reads != reads_before) fail("relock: refused ring access reached the ring");

  unlock_attempt(1'b1, 1'b1, status);
  expect_status(status, 1'b1, 1'b0, resets_option == RelockTrst ? 0 : 1, "unlock after the relock");
  ring_access(1'b0, 0, EpStatus, '0, result);
  if (result[31:24] != TesterTag || result[23:21] != SESS_ENDED || result[20:18] != VERDICT_ABORT)
    fail($sformatf(
         "relock: EP_STATUS 0x%08h, expected tag 0x%02h ENDED ABORT", result[31:0], TesterTag));

  program_registers();
  pulse_key_off();
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  if (session_index[0] != 2)
    fail($sformatf("relock: domain 0 isolated %0d times, expected 2", session_index[0]));
  resets_finish();
endtask

// ==========================================================================
// Early session end with seed bursts in flight
// ==========================================================================

bit early_seen;
bit early_held;

// The first sign of the early end at a port: the error beat, the release of
// the domain or the report. Held bursts must still be out at that point.
always @(posedge clk) begin
  if (resets_kind == ResetsEarlyEnd && !early_seen && por_n && rst_n) begin
    if ((u_device.axi_rvalid && u_device.axi_rready && u_device.axi_rresp != 2'b00) ||
        (iso_req_q[resets_domain] && !u_device.dom_iso_req[resets_domain]) ||
        (u_device.fc_event_valid && u_device.fc_event_domain == resets_domain)) begin
      early_seen = 1'b1;
      early_held = u_device.u_mem.held_pending() != 0;
      $display("early_end: session end seen at cycle %0d with %0d held bursts", cycle,
               u_device.u_mem.held_pending());
    end
  end
end

task automatic early_end();
  /*verilator no_inline_task*/
  program_registers();
  fork
    if (inject_enable) arm_injection();
  join_none
  start_program();
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  if (!early_seen || !early_held)
    fail("early_end: no seed burst of the ended session was held at its end");
  if (u_device.u_mem.held_bursts == 0) fail("early_end: no burst was held");
  $display("MEASURE held_bursts=%0d", u_device.u_mem.held_bursts);
  resets_finish();
endtask

// ==========================================================================
// Short rst_n pulse during an unlock attempt
// ==========================================================================

// Pulse offsets in clk cycles after the Update-DR of the RESPONSE. Up to 40
// the engine enters reset before the result, which comes about 48 cycles
// after Update-DR (one TCK to send the command, five cycles to cross it, 34
// to compute). From 70 on the result has been counted and the reply crosses
// back while the engine is reset.
localparam int unsigned PulseOffsets = 9;
localparam int unsigned PulseOffset[PulseOffsets] = '{2, 8, 14, 20, 26, 32, 38, 70, 90};
localparam int unsigned PulseCountedFrom = 70;

// One attempt with rst_n pulsed for resets_cycles clk cycles, shorter than
// two TCK periods, at the given offset after the RESPONSE is submitted. The
// crossing's request toggles once per command, so one or two challenge
// requests ahead of the RESPONSE leave the request line at either level.
task automatic unlock_attempt_pulsed(input bit correct, input int unsigned requests,
                                     input int unsigned offset, output logic [7:0] status);
  /*verilator no_inline_task*/
  logic [79:0] captured;
  logic [63:0] challenge;
  logic [63:0] response;
  bit          ready;

  ready = 1'b0;
  for (int k = 0; k < requests; k++) u_device.u_jtag.load_ir(IrChallenge);
  for (int k = 0; k < 20 && !ready; k++) begin
    u_device.u_jtag.idle(10);
    u_device.u_jtag.shift_dr(ChallengeLength, '0, captured);
    ready = captured[64];
  end
  challenge = captured[63:0];
  if (!ready) fail("pulse: challenge never ready");
  model_response(challenge, 0, response);
  response ^= 64'(!correct);

  scan_dr(IrResponse, ResponseLength, 80'(response), captured);
  repeat (offset) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (resets_cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;

  unlock_status(status);
  $display("pulse: %s response after %0d challenge requests, rst_n pulse %0d cycles after %s",
           correct ? "right" : "wrong", requests, offset,
           $sformatf("Update-DR, UNLOCK_STATUS 0x%02h", status));
endtask

task automatic unlock_rst_pulse();
  /*verilator no_inline_task*/
  logic        [7:0] status;
  int unsigned       failures;
  bit                counted;
  bit                correct;

  if (resets_cycles == 0 || 2.222ns * resets_cycles >= 40ns)
    fail($sformatf("pulse: %0d cycles is not shorter than two TCK periods", resets_cycles));
  auth_start();
  failures = 0;
  for (int requests = 1; requests <= 2; requests++) begin
    for (int n = 0; n < PulseOffsets; n++) begin
      // A wrong response where its result counts, in the first round only to
      // stay clear of the lockout. Elsewhere a right response, which counts
      // no failure, so a repeated delivery shows as an extra failure.
      counted = PulseOffset[n] >= PulseCountedFrom;
      correct = !(counted && requests == 1);
      unlock_attempt_pulsed(correct, requests, PulseOffset[n], status);
      if (!correct) failures++;
      expect_status(status, 1'b0, 1'b0, failures,
                    $sformatf("rst_n pulse %0d cycles after a %s response", PulseOffset[n],
                              correct ? "right" : "wrong"));
      check_auth_register(1'b0, 1'b0, failures, "after the rst_n pulse");

      // The next unlock works and counts nothing
      unlock_attempt(1'b1, 1'b1, status);
      expect_status(status, 1'b1, 1'b0, failures, "unlock after the rst_n pulse");
      check_auth_register(1'b1, 1'b0, failures, "unlock after the rst_n pulse");
    end
  end

  program_registers();
  pulse_key_off();
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  resets_finish();
endtask

// ==========================================================================
// Entry
// ==========================================================================

task automatic resets_case();
  /*verilator no_inline_task*/
  case (resets_kind)
    ResetsPor, ResetsRst, ResetsTrst, ResetsPwr: reset_alone();
    ResetsDrain: drain_after_reset();
    ResetsHandshake: reset_at_handshake();
    ResetsRelock: relock_idle();
    ResetsUnlockPulse: unlock_rst_pulse();
    default: early_end();
  endcase
endtask
