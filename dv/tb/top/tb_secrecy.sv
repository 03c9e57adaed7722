// ============================================================================
// tb_secrecy.sv
// Two devices with different keys compared port by port
// ============================================================================

`timescale 1ns / 1ps

module tb_secrecy;

  import jlb_pkg::*;
  import jlb_sched_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned NumDomains = 4;
  localparam int unsigned NumChains = 512;
  localparam int unsigned NumFields = 6;
  localparam int unsigned MaxTrngWords = 256;
  localparam longint WatchdogCycles = 3_000_000;

  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegTrigEn = 12'h00C;
  localparam logic [11:0] RegBaseSw = 12'h010;
  localparam logic [11:0] RegBudget = 12'h020;
  localparam logic [11:0] RegIntEnable = 12'h084;
  localparam logic [11:0] RegAuthStatus = 12'h0A8;
  localparam logic [31:0] CtrlSwStart = 32'h0000_0001;
  localparam logic [31:0] TrigEnSw = 32'h0000_0001;
  localparam logic [31:0] StatusBusy = 32'h0000_0001;
  localparam int unsigned ProgResultLsb = 12;
  localparam int unsigned ProgPass = 1;
  localparam int unsigned VerdictPass = 1;

  // Every register of the map, write-only ones included (they read zero)
  localparam int unsigned NumRegisters = 30;
  localparam logic [11:0] Registers[NumRegisters] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h06C,
      12'h070,
      12'h080,
      12'h084
  };
  localparam int unsigned NumMoreRegisters = 6;
  localparam logic [11:0] MoreRegisters[NumMoreRegisters] = '{
      12'h088,
      12'h090,
      12'h094,
      12'h0A0,
      12'h0A4,
      12'h0A8
  };

  // TAP instructions and data registers
  localparam logic [3:0] IrIdcode = 4'h1;
  localparam logic [3:0] IrChallenge = 4'h8;
  localparam logic [3:0] IrResponse = 4'h9;
  localparam logic [3:0] IrUnlockStatus = 4'hA;
  localparam logic [3:0] IrRingAccess = 4'hB;
  localparam int unsigned ChallengeLength = 65;
  localparam int unsigned ResponseLength = 64;
  localparam int unsigned UnlockStatusLength = 8;
  localparam int unsigned RingAccessLength = 51;
  localparam int unsigned ScanLength = 80;
  localparam int unsigned ChallengeReadyBit = 64;
  localparam int unsigned UnlockedBit = 0;
  localparam int unsigned LockoutBit = 1;
  localparam int unsigned BusyBit = 4;
  localparam int unsigned ValidBit = 7;
  localparam int unsigned RingSubmitBit = 48;
  localparam int unsigned RingLinkErrorBit = 48;
  localparam int unsigned RingRefusedBit = 49;
  localparam int unsigned RingDoneBit = 50;
  localparam logic [31:0] EpIdValue = 32'h4A4C_0001;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  logic   clk;
  logic   tck;
  logic   por_n;
  logic   rst_n;
  logic   trst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Devices and models
  // ==========================================================================

  // Device B is the twin of the harness. It sees the inputs of device A, which
  // is right for as long as its outputs equal those of device A, and the
  // comparison below checks exactly that. The models answer device A.
  jlb_tb_device #(.Twin(1'b1)) u_device (.*);

  logic [79:0] otp_key_a;
  logic [79:0] otp_key_b;

  // Outputs of the two devices
`define JLB_TB_IN(type, name)
`define JLB_TB_OUT(type, name) type name;
  typedef struct packed {
`include "jlb_tb_device_ports.svh"
  } outputs_t;
`undef JLB_TB_OUT

  outputs_t out_a;
  outputs_t out_b;

`define JLB_TB_OUT(type, name) \
    out_a.name = u_device.name; \
    out_b.name = u_device.gen_twin.name;
  always_comb begin
`include "jlb_tb_device_ports.svh"
  end
`undef JLB_TB_IN
`undef JLB_TB_OUT

  // ==========================================================================
  // Case files: program and unlock table
  // ==========================================================================

  string              casedir;
  logic        [31:0] program_base;
  int unsigned        budget;
  int unsigned        num_sessions;
  int unsigned        trng_count;
  logic        [63:0] trng_words    [MaxTrngWords];
  logic        [63:0] response_a    [MaxTrngWords];
  logic        [63:0] response_b    [MaxTrngWords];
  logic        [63:0] response_wrong[MaxTrngWords];

  int unsigned        errors;
  string              first_error;

  task automatic fail(input string reason);
    /*verilator no_inline_task*/
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 20) $error("%s", reason);
  endtask

  task automatic read_case(input string name);
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [79:0] field [NumFields];

    fd = $fopen({casedir, "/", name}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s/%s", casedir, name);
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
        "program_base": program_base = field[0][31:0];
        "region": u_device.u_mem.add_region(field[0][31:0], field[1][31:0], label);
        "plant": begin
          u_device.plant_kind      = 1;
          u_device.plant_chain_len = field[1][31:0];
        end
        "budget": budget = field[0][31:0];
        "session": num_sessions++;
        "key": begin
          otp_key_a = field[0];
          otp_key_b = field[1];
        end
        "word": begin
          trng_words[trng_count]     = field[0][63:0];
          response_a[trng_count]     = field[1][63:0];
          response_b[trng_count]     = field[2][63:0];
          response_wrong[trng_count] = field[3][63:0];
          trng_count++;
        end
        "trigger", "alarm", "result", "end": ;
        default: fail($sformatf("%s: unknown line %s", name, key));
      endcase
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // TAP state, captured bits of both devices
  // ==========================================================================

  typedef enum logic [3:0] {
    TapReset,
    TapIdle,
    TapSelectDr,
    TapCaptureDr,
    TapShiftDr,
    TapExit1Dr,
    TapPauseDr,
    TapExit2Dr,
    TapUpdateDr,
    TapSelectIr,
    TapCaptureIr,
    TapShiftIr,
    TapExit1Ir,
    TapPauseIr,
    TapExit2Ir,
    TapUpdateIr
  } tap_state_e;

  tap_state_e                   tap_state;
  logic        [           3:0] tap_ir;
  logic        [           3:0] tap_ir_shift;
  int unsigned                  tap_bit;
  logic        [ScanLength-1:0] captured_a;
  logic        [ScanLength-1:0] captured_b;

  function automatic tap_state_e tap_next(input tap_state_e state, input logic tms);
    case (state)
      TapReset:     return tms ? TapReset : TapIdle;
      TapIdle:      return tms ? TapSelectDr : TapIdle;
      TapSelectDr:  return tms ? TapSelectIr : TapCaptureDr;
      TapCaptureDr: return tms ? TapExit1Dr : TapShiftDr;
      TapShiftDr:   return tms ? TapExit1Dr : TapShiftDr;
      TapExit1Dr:   return tms ? TapUpdateDr : TapPauseDr;
      TapPauseDr:   return tms ? TapExit2Dr : TapPauseDr;
      TapExit2Dr:   return tms ? TapUpdateDr : TapShiftDr;
      TapUpdateDr:  return tms ? TapSelectDr : TapIdle;
      TapSelectIr:  return tms ? TapReset : TapCaptureIr;
      TapCaptureIr: return tms ? TapExit1Ir : TapShiftIr;
      TapShiftIr:   return tms ? TapExit1Ir : TapShiftIr;
      TapExit1Ir:   return tms ? TapUpdateIr : TapPauseIr;
      TapPauseIr:   return tms ? TapExit2Ir : TapPauseIr;
      TapExit2Ir:   return tms ? TapUpdateIr : TapShiftIr;
      default:      return tms ? TapSelectDr : TapIdle;
    endcase
  endfunction

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state = TapReset;
      tap_ir    = IrIdcode;
      tap_bit   = 0;
    end else begin
      if (tap_state == TapCaptureDr) tap_bit = 0;
      if (tap_state == TapShiftDr && tap_bit < ScanLength) begin
        captured_a[tap_bit] = out_a.jtag_tdo;
        captured_b[tap_bit] = out_b.jtag_tdo;
        tap_bit++;
      end
      if (tap_state == TapShiftIr) tap_ir_shift = {u_device.jtag_tdi, tap_ir_shift[3:1]};
      if (tap_state == TapUpdateIr) tap_ir = tap_ir_shift;
      if (tap_state == TapReset) tap_ir = IrIdcode;
      tap_state = tap_next(tap_state, u_device.jtag_tms);
    end
  end

  // ==========================================================================
  // Port comparison
  // ==========================================================================

  // Once one device is unlocked and the other is not, TDO may differ in the
  // UNLOCK_STATUS bits unlocked, lockout and fail_count, and in the RING_ACCESS
  // result other than done and link_error, and AUTH_STATUS may differ in
  // its low four bits. A TDO allowance holds from the bit that earns it until
  // the next shifted bit, because TDO keeps its last value between scans.
  bit          unlock_differs;
  bit          tdo_allowed;
  bit          prdata_allowed;
  longint      compared_cycles;
  int unsigned port_differences;
  int unsigned allowed_differences;

  function automatic bit tdo_bit_allowed(input logic [3:0] instruction, input int unsigned index);
    if (instruction == IrUnlockStatus) return index <= 3;
    if (instruction == IrRingAccess) return index <= 47 || index == RingRefusedBit;
    return 1'b0;
  endfunction

  always @(negedge tck) begin
    if (tap_state == TapShiftDr) tdo_allowed = unlock_differs && tdo_bit_allowed(tap_ir, tap_bit);
  end

  // Read data is registered in the setup phase and held until the next read
  always @(posedge clk) begin
    if (u_device.apb_psel && !u_device.apb_penable && !u_device.apb_pwrite)
      prdata_allowed <= unlock_differs && u_device.apb_paddr[11:2] == RegAuthStatus[11:2];
  end

  always @(negedge clk) begin
    outputs_t difference;
    outputs_t allowed;

    if (por_n === 1'b1) begin
      compared_cycles++;
      allowed = '0;
      allowed.apb_prdata[3:0] = {4{prdata_allowed}};
      allowed.jtag_tdo = tdo_allowed;
      if ((out_a | allowed) !== (out_b | allowed)) begin
        port_differences++;
        difference = (out_a ^ out_b) & ~allowed;
        if (port_differences <= 10) report_difference(difference);
      end else if (out_a !== out_b) begin
        allowed_differences++;
      end
    end
  end

  // Every output of the port list is named, so a port added to jlb_top is
  // reported without a change here
  function automatic void report_difference(input outputs_t difference);
    string ports;

    ports = "";
`define JLB_TB_IN(type, name)
`define JLB_TB_OUT(type, name) \
    if (difference.name !== '0) ports = {ports, `" name`"};
`include "jlb_tb_device_ports.svh"
`undef JLB_TB_IN
`undef JLB_TB_OUT
    $display("difference at cycle %0d:%s (tdo A %b B %b, prdata A %08h B %08h)", cycle, ports,
             out_a.jtag_tdo, out_b.jtag_tdo, out_a.apb_prdata, out_b.apb_prdata);
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================

  logic [31:0] rdata_b;

  always @(posedge clk) begin
    if (u_device.apb_psel && u_device.apb_penable && out_a.apb_pready && !u_device.apb_pwrite)
      rdata_b <= out_b.apb_prdata;
  end

  task automatic power_on();
    /*verilator no_inline_task*/
    @(negedge clk);
    por_n  = 1'b0;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    por_n  = 1'b1;
    trst_n = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    u_device.u_fc.clear();
    u_device.u_jtag.reset_tap();
  endtask

  task automatic read_registers();
    /*verilator no_inline_task*/
    logic [31:0] data;

    for (int k = 0; k < NumRegisters; k++) u_device.u_apb.read(Registers[k], data);
    for (int k = 0; k < NumMoreRegisters; k++) u_device.u_apb.read(MoreRegisters[k], data);
  endtask

  // Scan of one data register; the captured bits of both devices are
  // returned
  task automatic scan(input logic [3:0] code, input int unsigned length,
                      input logic [ScanLength-1:0] data_in, output logic [ScanLength-1:0] seen_a,
                      output logic [ScanLength-1:0] seen_b);
    /*verilator no_inline_task*/
    logic [ScanLength-1:0] unused;

    u_device.u_jtag.load_ir(code);
    u_device.u_jtag.shift_dr(length, data_in, unused);
    seen_a = captured_a & ((ScanLength'(1) << length) - 1);
    seen_b = captured_b & ((ScanLength'(1) << length) - 1);
  endtask

  // Every instruction code once, RESPONSE aside because its update is an
  // attempt. RING_ACCESS is scanned with submit low.
  task automatic scan_instructions();
    /*verilator no_inline_task*/
    logic [ScanLength-1:0] seen_a;
    logic [ScanLength-1:0] seen_b;

    for (int code = 0; code < 16; code++) begin
      if (4'(code) == IrResponse) continue;
      scan(4'(code), ScanLength, '0, seen_a, seen_b);
      u_device.u_jtag.idle(20);
    end
  endtask

  task automatic unlock_status(output logic [7:0] status_a, output logic [7:0] status_b);
    /*verilator no_inline_task*/
    logic [ScanLength-1:0] seen_a;
    logic [ScanLength-1:0] seen_b;

    for (int k = 0; k < 40; k++) begin
      u_device.u_jtag.idle(20);
      scan(IrUnlockStatus, UnlockStatusLength, '0, seen_a, seen_b);
      if (seen_a[ValidBit] && !seen_a[BusyBit] && seen_b[ValidBit] && !seen_b[BusyBit]) break;
    end
    status_a = seen_a[7:0];
    status_b = seen_b[7:0];
    if (!status_a[ValidBit] || status_a[BusyBit] || !status_b[ValidBit] || status_b[BusyBit])
      fail($sformatf("UNLOCK_STATUS %02h and %02h never valid and idle", status_a, status_b));
  endtask

  // One attempt with the response of key A, key B or neither
  typedef enum int {
    ResponseWrong,
    ResponseKeyB
  } response_e;

  task automatic attempt(input response_e kind, output logic [7:0] status_a,
                         output logic [7:0] status_b);
    /*verilator no_inline_task*/
    logic [ScanLength-1:0] seen_a;
    logic [ScanLength-1:0] seen_b;
    logic [          63:0] challenge;
    logic [          63:0] response;
    bit                    found;

    u_device.u_jtag.load_ir(IrChallenge);
    for (int k = 0; k < 20; k++) begin
      u_device.u_jtag.idle(10);
      u_device.u_jtag.shift_dr(ChallengeLength, '0, seen_a);
      if (seen_a[ChallengeReadyBit]) break;
    end
    if (!seen_a[ChallengeReadyBit]) fail("challenge never ready");
    challenge = seen_a[63:0];
    found = 1'b0;
    response = '0;
    for (int k = 0; k < trng_count; k++) begin
      if (trng_words[k] == challenge) begin
        response = kind == ResponseKeyB ? response_b[k] : response_wrong[k];
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("challenge %016h is no TRNG word of the table", challenge));
    scan(IrResponse, ResponseLength, ScanLength'(response), seen_a, seen_b);
    unlock_status(status_a, status_b);
    $display("attempt %s at cycle %0d: UNLOCK_STATUS A %02h B %02h",
             kind == ResponseKeyB ? "with key B's response" : "wrong for both", cycle, status_a,
             status_b);
  endtask

  task automatic ring_read(output logic [50:0] result_a, output logic [50:0] result_b);
    /*verilator no_inline_task*/
    logic [ScanLength-1:0] request;
    logic [ScanLength-1:0] seen_a;
    logic [ScanLength-1:0] seen_b;

    request = '0;
    request[42:32] = EpId;
    request[47:44] = 4'd1;
    request[RingSubmitBit] = 1'b1;
    scan(IrRingAccess, RingAccessLength, request, seen_a, seen_b);
    for (int k = 0; k < 40; k++) begin
      u_device.u_jtag.idle(20);
      scan(IrRingAccess, RingAccessLength, '0, seen_a, seen_b);
      if (seen_a[RingDoneBit] && seen_b[RingDoneBit]) break;
    end
    result_a = seen_a[50:0];
    result_b = seen_b[50:0];
    if (!result_a[RingDoneBit] || !result_b[RingDoneBit]) fail("ring access never done");
  endtask

  task automatic expect_status(input logic [7:0] status, input bit unlocked, input bit lockout,
                               input int unsigned failures, input string what);
    /*verilator no_inline_task*/
    if (status[UnlockedBit] != unlocked || status[LockoutBit] != lockout || status[3:2] != failures)
      fail($sformatf(
           "%s: UNLOCK_STATUS %02h, expected unlocked %0b lockout %0b count %0d",
           what,
           status,
           unlocked,
           lockout,
           failures
           ));
  endtask

  task automatic run_program();
    /*verilator no_inline_task*/
    logic   [31:0] status;
    longint        start;

    u_device.u_apb.write(RegIntEnable, 32'h1);
    u_device.u_apb.write(RegBudget, budget);
    u_device.u_apb.write(RegBaseSw, program_base);
    u_device.u_apb.write(RegTrigEn, TrigEnSw);
    u_device.u_apb.write(RegCtrl, CtrlSwStart);
    read_registers();
    start = cycle;
    forever begin
      repeat (64) @(posedge clk);
      u_device.u_apb.read(RegStatus, status);
      if (!(status & StatusBusy)) break;
      if (cycle - start > 400_000) begin
        fail("program still busy");
        break;
      end
    end
    if (((status >> ProgResultLsb) & 7) != ProgPass)
      fail($sformatf("program result %0d, expected PASS", (status >> ProgResultLsb) & 7));
    if (u_device.u_fc.events.size() != num_sessions)
      fail($sformatf("%0d session reports, %0d sessions", u_device.u_fc.events.size(), num_sessions
           ));
    foreach (u_device.u_fc.events[k]) begin
      if (u_device.u_fc.events[k].verdict != VerdictPass) fail("a session did not pass");
    end
  endtask

  // Program, TAP traffic and three wrong attempts, with every port equal
  task automatic phase_wrong();
    /*verilator no_inline_task*/
    logic [ 7:0] status_a;
    logic [ 7:0] status_b;
    logic [50:0] result_a;
    logic [50:0] result_b;

    $display("phase 1: three wrong attempts on both devices");
    unlock_differs = 1'b0;
    power_on();
    fork
      run_program();
      begin
        scan_instructions();
        for (int n = 1; n <= 3; n++) begin
          attempt(ResponseWrong, status_a, status_b);
          expect_status(status_a, 1'b0, n == 3, n, "device A, wrong attempt");
          expect_status(status_b, 1'b0, n == 3, n, "device B, wrong attempt");
        end
      end
    join
    ring_read(result_a, result_b);
    if (!result_a[RingRefusedBit]) fail("ring access not refused in lockout");
    read_registers();
    scan_instructions();
  endtask

  // The response of key B alone: device B unlocks and device A counts a failure
  task automatic phase_unlock();
    /*verilator no_inline_task*/
    logic [ 7:0] status_a;
    logic [ 7:0] status_b;
    logic [50:0] result_a;
    logic [50:0] result_b;
    logic [31:0] data;

    $display("phase 2: key B's response on both devices");
    power_on();
    fork
      run_program();
      begin
        scan_instructions();
        unlock_differs = 1'b1;
        attempt(ResponseKeyB, status_a, status_b);
        expect_status(status_a, 1'b0, 1'b0, 1, "device A, key B's response");
        expect_status(status_b, 1'b1, 1'b0, 0, "device B, its own response");
      end
    join
    ring_read(result_a, result_b);
    if (!result_a[RingRefusedBit]) fail("device A: ring access not refused while locked");
    if (result_b[RingRefusedBit] || result_b[RingLinkErrorBit] || result_b[47:32] != 0 ||
        result_b[31:0] != EpIdValue)
      fail($sformatf("device B: EP_ID read over the ring gives %013h", result_b));
    u_device.u_apb.read(RegAuthStatus, data);
    @(negedge clk);
    if (data[3:0] != 4'b0100 || rdata_b[3:0] != 4'b0001)
      fail($sformatf("AUTH_STATUS A %08h B %08h", data, rdata_b));
    read_registers();
    scan_instructions();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    cycle = 0;
    por_n = 1'b0;
    rst_n = 1'b0;
    trst_n = 1'b0;
    num_sessions = 0;
    trng_count = 0;
    budget = 16;
    unlock_differs = 1'b0;
    tdo_allowed = 1'b0;
    prdata_allowed = 1'b0;
    compared_cycles = 0;
    port_differences = 0;
    allowed_differences = 0;
    u_device.u_mem.latency_min = 0;
    u_device.u_mem.latency_max = 30;
    u_device.u_mem.arready_percent = 70;
    u_device.u_mem.rvalid_percent = 80;

    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    read_case("secrecy.cfg");
    read_case("secrecy.exp");
    read_case("secrecy.auth");
    $readmemh({casedir, "/secrecy.mem"}, u_device.u_mem.mem);
    if (trng_count == 0) $fatal(1, "TEST FAILED: no TRNG words in the unlock table");
    if (otp_key_a == otp_key_b) fail("the two device keys are equal");
    u_device.otp_key = otp_key_a;
    u_device.gen_twin.otp_key = otp_key_b;
    for (int k = 0; k < trng_count; k++) u_device.trng_words.push_back(trng_words[k]);
    u_device.trng_data = u_device.trng_word();

    phase_wrong();
    if (port_differences != 0)
      fail($sformatf("%0d cycles with ports that differ", port_differences));
    $display("MEASURE phase=1 compared_cycles=%0d differing_cycles=%0d", compared_cycles,
             port_differences);

    compared_cycles = 0;
    phase_unlock();
    if (port_differences != 0)
      fail($sformatf("%0d cycles with ports that differ beyond the unlock", port_differences));
    if (allowed_differences == 0) fail("the unlock of device B never showed on a port");
    $display("MEASURE phase=2 compared_cycles=%0d allowed_differences=%0d", compared_cycles,
             allowed_differences);
    if (u_device.u_mem.errors != 0)
      fail($sformatf("%0d memory model errors", u_device.u_mem.errors));
    if (u_device.u_apb.timeouts != 0)
      fail($sformatf("%0d APB transfers without PREADY", u_device.u_apb.timeouts));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    wait (cycle > WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

endmodule
