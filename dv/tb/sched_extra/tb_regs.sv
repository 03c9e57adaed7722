// ============================================================================
// tb_regs.sv
// Register block testbench for the APB map and events
// ============================================================================

`timescale 1ns / 1ps

module tb_regs;
  import jlb_pkg::*;
  import jlb_sched_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegTrigEn = 12'h00C;
  localparam logic [11:0] RegBaseSw = 12'h010;
  localparam logic [11:0] RegBudget = 12'h020;
  localparam logic [11:0] RegTimerPeriod = 12'h024;
  localparam logic [11:0] RegHsTimeout = 12'h028;
  localparam logic [11:0] RegStatusTimeout = 12'h02C;
  localparam logic [11:0] RegRespTimeout = 12'h030;
  localparam logic [11:0] RegAttemptLimit = 12'h034;
  localparam logic [11:0] RegInject = 12'h038;
  localparam logic [11:0] RegVerdict0 = 12'h040;
  localparam logic [11:0] RegOverrun = 12'h050;
  localparam logic [11:0] RegLinkErrors = 12'h054;
  localparam logic [11:0] RegUndeliverable = 12'h058;
  localparam logic [11:0] RegAxiErrors = 12'h05C;
  localparam logic [11:0] RegFailLog0 = 12'h060;
  localparam logic [11:0] RegFailLog1 = 12'h064;
  localparam logic [11:0] RegFailLog2 = 12'h068;
  localparam logic [11:0] RegFailLog3 = 12'h06C;
  localparam logic [11:0] RegFailPop = 12'h070;
  localparam logic [11:0] RegIntStatus = 12'h080;
  localparam logic [11:0] RegIntEnable = 12'h084;
  localparam logic [11:0] RegIntClear = 12'h088;
  localparam logic [11:0] RegAlarmStatus = 12'h090;
  localparam logic [11:0] RegAlarmClear = 12'h094;
  localparam logic [11:0] RegParityTest = 12'h0A0;
  localparam logic [11:0] RegParityStatus = 12'h0A4;
  localparam logic [11:0] RegAuthStatus = 12'h0A8;
  localparam logic [11:0] RegPowerFails = 12'h0B4;
  localparam logic [11:0] RegScanEnOneCycle = 12'h0B8;
  localparam logic [11:0] RegLaunchSkips = 12'h0BC;
  localparam logic [11:0] RegGroupStatus = 12'h0E0;
  localparam logic [11:0] RegGroupLinkErrors = 12'h0E4;
  localparam logic [11:0] RegRepairBase = 12'h0C0;
  localparam logic [11:0] RegRepairAutoEn = 12'h0C4;
  localparam logic [11:0] RegRepairWeight = 12'h0C8;
  localparam logic [11:0] RegRepairReq = 12'h0CC;
  localparam logic [11:0] RegRepairStatus = 12'h0D0;
  localparam logic [11:0] RegMemFlags = 12'h0D4;
  localparam logic [11:0] RegChainLog0 = 12'h100;
  localparam logic [11:0] RegChainStatus = 12'h140;
  localparam logic [31:0] IdValue = 32'h4A4C_5301;

  localparam int unsigned IntProgEnd = 0;
  localparam int unsigned IntParity = 1;
  localparam int unsigned IntStartRefused = 2;
  localparam int unsigned IntFailLog = 3;
  localparam int unsigned IntOverrun = 4;
  localparam int unsigned IntLinkError = 5;
  localparam int unsigned IntRepairFail = 6;
  localparam int unsigned IntPowerReturn = 7;
  localparam int unsigned IntChainOverflow = 8;
  localparam int unsigned AlarmProgram = 0;
  localparam int unsigned AlarmParity = 1;
  localparam int unsigned AlarmRepair = 2;
  localparam int unsigned AlarmPowerReturn = 3;
  localparam int unsigned StatusStartRefused = 8;
  localparam logic [31:0] ParityFlip = 32'h0000_0100;
  localparam int unsigned FailLogEntries = 16;
  localparam int unsigned ChainLogEntries = 4;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned IntEnableIndex = 12;

  // Reset values of the repair registers in the second instance
  localparam logic [31:0] ParamRepairBase = 32'hDEAD_BEEF;
  localparam logic [NumDomains-1:0] ParamRepairAuto = 4'b1010;
  localparam logic [NumDomains-1:0] ParamScanEnOneCycle = 4'b0110;

  // Protected registers in PARITY_TEST.REG order, with their writable bits
  localparam int unsigned NumProtected = 16;
  localparam logic [NumProtected-1:0][11:0] ProtectedAddr = {
    12'h0C8, 12'h0C4, 12'h0C0, 12'h084, 12'h038, 12'h034, 12'h030, 12'h02C, 12'h028, 12'h024,
    12'h020, 12'h01C, 12'h018, 12'h014, 12'h010, 12'h00C
  };
  localparam logic [NumProtected-1:0][31:0] ProtectedMask = {
    32'h0000_00FF, 32'h0000_000F, 32'hFFFF_FF80, 32'h0000_01FF, 32'h0000_0FF1, 32'h0000_000F, 32'h0000_FFFF, 32'h0000_FFFF,
    32'h0000_FFFF, 32'h00FF_FFFF, 32'h0000_03FF, 32'hFFFF_FFC0, 32'hFFFF_FFC0,
    32'hFFFF_FFC0, 32'hFFFF_FFC0, 32'h0000_000F
  };
  localparam logic [NumProtected-1:0][31:0] ProtectedReset = {
    32'h0000_0010, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0004, 32'h0000_0200, 32'h0000_1000,
    32'h0000_0100, 32'h0000_0000, 32'h0000_03FF, 32'h0000_0000, 32'h0000_0000,
    32'h0000_0000, 32'h0000_0000, 32'h0000_0000
  };

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [          11:0] apb_paddr;
  logic [          31:0] apb_pwdata;
  logic [           3:0] apb_pstrb;
  logic [          31:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  host_cfg_t             regs_host_cfg;
  sched_cfg_t            regs_sched_cfg;
  logic                  regs_sched_sw_start_p;
  logic                  regs_sched_sw_abort_p;
  sched_state_t          sched_regs_state;
  logic                  sched_regs_prog_end_p;
  logic                  sched_regs_fail_valid_p;
  fail_log_entry_t       sched_regs_fail;
  logic [ NumChains-1:0] sched_regs_chain;
  logic                  irq;
  logic                  fc_alarm;
  logic                  host_regs_inject_done_p;
  logic                  host_regs_undeliverable_p;
  logic [NumDomains-1:0] host_regs_link_error_p;
  logic [NumDomains-1:0] host_regs_power_fail_p;
  logic                  sched_regs_start_refused_p;
  logic                  sched_regs_overrun_p;
  prog_result_e          sched_regs_prog_result;
  logic                  sched_regs_prog_alarm_p;
  logic                  sched_regs_axi_error_p;
  logic                  sched_regs_axi_stray_p;
  logic                  sched_regs_verdict_p;
  logic [   DomIdxW-1:0] sched_regs_verdict_domain;
  verdict_e              sched_regs_verdict;
  logic [NumDomains-1:0] regs_sched_repair_req_p;
  logic [NumDomains-1:0] sched_regs_repair_pending;
  logic                  sched_regs_repair_p;
  logic [   DomIdxW-1:0] sched_regs_repair_domain;
  verdict_e              sched_regs_repair_verdict;
  logic                  sched_regs_mem_flags_p;
  logic [   DomIdxW-1:0] sched_regs_mem_flags_domain;
  logic [NumMemories-1:0] sched_regs_mem_flags;
  logic [NumDomains-1:0] sched_regs_mem_flags_clear_p;
  logic [NumDomains-1:0] sched_regs_power_return_p;
  logic                  host_regs_group_link_error_p;
  group_status_t         sched_regs_group_status;
  logic                  sched_regs_launch_skip_p;
  logic [NumDomains-1:0] dom_repair_done;
  logic [          31:0] param_prdata;
  logic                  param_pslverr;
  logic                  param_pready;
  sched_cfg_t            param_sched_cfg;
  logic [NumDomains-1:0] param_repair_req_p;
  logic                  param_irq;
  logic                  param_fc_alarm;

  initial clk = 1'b0;
  always #1.111ns clk = !clk;

  jlb_regs u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_pstrb                 (apb_pstrb),
      .apb_pprot                 (3'b000),
      .apb_prdata                (apb_prdata),
      .apb_pready                (apb_pready),
      .apb_pslverr               (apb_pslverr),
      .regs_host_cfg             (regs_host_cfg),
      .host_regs_inject_done_p   (host_regs_inject_done_p),
      .host_regs_undeliverable_p (host_regs_undeliverable_p),
      .host_regs_link_error_p    (host_regs_link_error_p),
      .host_regs_power_fail_p    (host_regs_power_fail_p),
      .host_regs_group_link_error_p(host_regs_group_link_error_p),
      .regs_sched_cfg            (regs_sched_cfg),
      .regs_sched_sw_start_p     (regs_sched_sw_start_p),
      .regs_sched_sw_abort_p     (regs_sched_sw_abort_p),
      .sched_regs_state          (sched_regs_state),
      .sched_regs_start_refused_p(sched_regs_start_refused_p),
      .sched_regs_overrun_p      (sched_regs_overrun_p),
      .sched_regs_prog_end_p     (sched_regs_prog_end_p),
      .sched_regs_prog_result    (sched_regs_prog_result),
      .sched_regs_prog_alarm_p   (sched_regs_prog_alarm_p),
      .sched_regs_verdict_p      (sched_regs_verdict_p),
      .sched_regs_verdict_domain (sched_regs_verdict_domain),
      .sched_regs_verdict        (sched_regs_verdict),
      .sched_regs_fail_valid_p   (sched_regs_fail_valid_p),
      .sched_regs_fail           (sched_regs_fail),
      .sched_regs_chain          (sched_regs_chain),
      .sched_regs_axi_error_p    (sched_regs_axi_error_p),
      .sched_regs_axi_stray_p    (sched_regs_axi_stray_p),
      .regs_sched_repair_req_p   (regs_sched_repair_req_p),
      .sched_regs_repair_pending (sched_regs_repair_pending),
      .sched_regs_repair_p       (sched_regs_repair_p),
      .sched_regs_repair_domain  (sched_regs_repair_domain),
      .sched_regs_repair_verdict (sched_regs_repair_verdict),
      .sched_regs_mem_flags_p    (sched_regs_mem_flags_p),
      .sched_regs_mem_flags_domain(sched_regs_mem_flags_domain),
      .sched_regs_mem_flags      (sched_regs_mem_flags),
      .sched_regs_mem_flags_clear_p(sched_regs_mem_flags_clear_p),
      .sched_regs_power_return_p (sched_regs_power_return_p),
      .sched_regs_group_status   (sched_regs_group_status),
      .sched_regs_launch_skip_p  (sched_regs_launch_skip_p),
      .dom_repair_done           (dom_repair_done),
      .auth_regs_unlocked        (1'b0),
      .auth_regs_lockout         (1'b0),
      .auth_regs_fail_count      (2'b00),
      .irq                       (irq),
      .fc_alarm                  (fc_alarm)
  );

  // Second instance with other repair reset values, on the same APB bus and
  // with no events
  jlb_regs #(
      .RepairBaseReset(ParamRepairBase),
      .RepairAutoReset(ParamRepairAuto),
      .ScanEnOneCycle (ParamScanEnOneCycle)
  ) u_dut_param (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .apb_psel                  (apb_psel),
      .apb_penable               (apb_penable),
      .apb_pwrite                (apb_pwrite),
      .apb_paddr                 (apb_paddr),
      .apb_pwdata                (apb_pwdata),
      .apb_pstrb                 (apb_pstrb),
      .apb_pprot                 (3'b000),
      .apb_prdata                (param_prdata),
      .apb_pready                (param_pready),
      .apb_pslverr               (param_pslverr),
      .regs_host_cfg             (),
      .host_regs_inject_done_p   (1'b0),
      .host_regs_undeliverable_p (1'b0),
      .host_regs_link_error_p    ('0),
      .host_regs_power_fail_p    ('0),
      .host_regs_group_link_error_p(1'b0),
      .regs_sched_cfg            (param_sched_cfg),
      .regs_sched_sw_start_p     (),
      .regs_sched_sw_abort_p     (),
      .sched_regs_state          ('0),
      .sched_regs_start_refused_p(1'b0),
      .sched_regs_overrun_p      (1'b0),
      .sched_regs_prog_end_p     (1'b0),
      .sched_regs_prog_result    (PROG_NONE),
      .sched_regs_prog_alarm_p   (1'b0),
      .sched_regs_verdict_p      (1'b0),
      .sched_regs_verdict_domain ('0),
      .sched_regs_verdict        (VERDICT_NONE),
      .sched_regs_fail_valid_p   (1'b0),
      .sched_regs_fail           ('0),
      .sched_regs_chain          ('0),
      .sched_regs_axi_error_p    (1'b0),
      .sched_regs_axi_stray_p    (1'b0),
      .regs_sched_repair_req_p   (param_repair_req_p),
      .sched_regs_repair_pending ('0),
      .sched_regs_repair_p       (1'b0),
      .sched_regs_repair_domain  ('0),
      .sched_regs_repair_verdict (VERDICT_NONE),
      .sched_regs_mem_flags_p    (1'b0),
      .sched_regs_mem_flags_domain('0),
      .sched_regs_mem_flags      ('0),
      .sched_regs_mem_flags_clear_p('0),
      .sched_regs_power_return_p ('0),
      .sched_regs_group_status   ('0),
      .sched_regs_launch_skip_p  (1'b0),
      .dom_repair_done           ('0),
      .auth_regs_unlocked        (1'b0),
      .auth_regs_lockout         (1'b0),
      .auth_regs_fail_count      (2'b00),
      .irq                       (param_irq),
      .fc_alarm                  (param_fc_alarm)
  );

  // ==========================================================================
  // Watchdog and errors
  // ==========================================================================

  int unsigned cycle;
  int unsigned errors;
  string       first_error;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  task automatic fail(input string reason);
    /*verilator no_inline_task*/
    if (errors == 0) first_error = reason;
    errors++;
    $display("[%0d] ERROR: %s", cycle, reason);
  endtask

  // Start pulses seen on the scheduler side
  int unsigned start_pulses;
  int unsigned repair_req_pulses[NumDomains];

  always @(posedge clk) begin
    if (rst_n && regs_sched_sw_start_p) start_pulses <= start_pulses + 1;
    for (int d = 0; d < NumDomains; d++) begin
      if (rst_n && regs_sched_repair_req_p[d]) repair_req_pulses[d] <= repair_req_pulses[d] + 1;
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  logic [31:0] last_param_rdata;
  logic        last_param_slverr;

  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] rdata, output logic slverr);
    /*verilator no_inline_task*/
    transfer_strobe(write, address, data, 4'hF, rdata, slverr);
  endtask

  task automatic transfer_strobe(input logic write, input logic [11:0] address,
                                 input logic [31:0] data, input logic [3:0] strobe,
                                 output logic [31:0] rdata, output logic slverr);
    /*verilator no_inline_task*/
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = data;
    apb_pstrb   = strobe;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    last_param_rdata  = param_prdata;
    last_param_slverr = param_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    logic        slverr;
    transfer(1'b1, address, data, unused, slverr);
    if (slverr) fail($sformatf("write 0x%03h = 0x%08h answered PSLVERR", address, data));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    transfer(1'b0, address, '0, data, slverr);
    if (slverr) fail($sformatf("read 0x%03h answered PSLVERR", address));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // CTRL is a write-only register in the map: no error, one pulse per 1
  task automatic test_ctrl_write();
    /*verilator no_inline_task*/
    write_reg(RegCtrl, 32'h0000_0001);
    repeat (4) @(posedge clk);
    if (start_pulses != 1) fail($sformatf("%0d start pulses for one SW_START", start_pulses));
    write_reg(RegCtrl, 32'h0000_0004);
    repeat (4) @(posedge clk);
    if (start_pulses != 1) fail("start pulse from a write without SW_START");
  endtask

  // Only INT_CLEAR clears an interrupt status bit
  task automatic test_int_clear();
    /*verilator no_inline_task*/
    logic [31:0] data;
    @(negedge clk);
    sched_regs_prog_end_p = 1'b1;
    @(negedge clk);
    sched_regs_prog_end_p = 1'b0;
    repeat (2) @(posedge clk);
    read_reg(RegIntStatus, data);
    if (!data[IntProgEnd]) fail("PROG_END not set by its event");
    write_reg(RegIntEnable, 32'h0000_003F);
    write_reg(RegCtrl, 32'h0000_0004);
    read_reg(RegIntStatus, data);
    if (!data[IntProgEnd]) fail("PROG_END cleared by a write to another register");
    if (!irq) fail("irq low with PROG_END set and enabled");
    write_reg(RegIntClear, 32'h0000_0001 << IntProgEnd);
    read_reg(RegIntStatus, data);
    if (data[IntProgEnd]) fail("PROG_END not cleared by INT_CLEAR");
  endtask

  // An entry that finds the log full sets OVERFLOW until the log is empty
  task automatic test_fail_overflow();
    /*verilator no_inline_task*/
    logic [31:0] data;
    for (int n = 0; n <= FailLogEntries; n++) begin
      @(negedge clk);
      sched_regs_fail_valid_p = 1'b1;
      sched_regs_fail = fail_log_entry_t'({$urandom, $urandom, $urandom, $urandom});
      @(negedge clk);
      sched_regs_fail_valid_p = 1'b0;
    end
    repeat (2) @(posedge clk);
    read_reg(RegFailLog1, data);
    if (data[20:16] != 5'(FailLogEntries)) begin
      fail($sformatf("LEVEL %0d after 17 entries", data[20:16]));
    end
    read_reg(RegFailLog0, data);
    if (!data[31] || !data[30]) fail("VALID and OVERFLOW not both set with the log overfull");
    for (int n = FailLogEntries - 1; n >= 0; n--) begin
      write_reg(RegFailPop, 32'h0000_0001);
      read_reg(RegFailLog0, data);
      if (n > 0 && !data[30]) begin
        fail($sformatf("OVERFLOW cleared with %0d entries left", n));
        break;
      end
      if (n == 0 && (data[31] || data[30])) fail("VALID or OVERFLOW set after the log was emptied");
    end
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic slverr_seen;

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected,
                            input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    read_reg(address, data);
    if (data !== expected) begin
      fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, address, data, expected));
    end
  endtask

  // Holds a pulse input high for a number of cycles, one event per cycle
  task automatic pulse_events(input int unsigned cycles, input logic undeliverable,
                              input logic [NumDomains-1:0] link_error, input logic overrun,
                              input logic axi_error, input logic axi_stray);
    /*verilator no_inline_task*/
    if (cycles == 0) return;
    @(negedge clk);
    host_regs_undeliverable_p = undeliverable;
    host_regs_link_error_p    = link_error;
    sched_regs_overrun_p      = overrun;
    sched_regs_axi_error_p    = axi_error;
    sched_regs_axi_stray_p    = axi_stray;
    repeat (cycles) @(negedge clk);
    host_regs_undeliverable_p = 1'b0;
    host_regs_link_error_p    = '0;
    sched_regs_overrun_p      = 1'b0;
    sched_regs_axi_error_p    = 1'b0;
    sched_regs_axi_stray_p    = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic push_fail(input fail_log_entry_t entry);
    /*verilator no_inline_task*/
    @(negedge clk);
    sched_regs_fail_valid_p = 1'b1;
    sched_regs_fail = entry;
    @(negedge clk);
    sched_regs_fail_valid_p = 1'b0;
  endtask

  function automatic fail_log_entry_t make_entry(input int unsigned n);
    fail_log_entry_t entry;
    entry = '0;
    entry.domain = DomIdxW'(n);
    entry.kind = n[0];
    entry.entry.window_index = WindowW'(16'h1000 + n);
    entry.entry.last_pattern = PatternW'(16'hA000 + 3 * n);
    entry.entry.signature = {32'hC0DE_0000 + n, 32'h5A00_0000 ^ (n * 32'h0101_0101)};
    return entry;
  endfunction

  task automatic check_head(input fail_log_entry_t entry, input int unsigned level,
                            input logic overflow, input string what);
    /*verilator no_inline_task*/
    logic [31:0] expected;
    expected = {1'b1, overflow, entry.kind, 3'b000, entry.domain, 8'h00, entry.entry.window_index};
    expect_reg(RegFailLog0, expected, {what, " FAIL_LOG0"});
    expected = {11'd0, 5'(level), entry.entry.last_pattern};
    expect_reg(RegFailLog1, expected, {what, " FAIL_LOG1"});
    expect_reg(RegFailLog2, entry.entry.signature[31:0], {what, " FAIL_LOG2"});
    expect_reg(RegFailLog3, entry.entry.signature[63:32], {what, " FAIL_LOG3"});
  endtask

  // Counters count single events and saturate at all ones
  task automatic test_counters();
    /*verilator no_inline_task*/
    logic [31:0] data;
    expect_reg(RegOverrun, 32'h0, "OVERRUN after reset");
    expect_reg(RegLinkErrors, 32'h0, "LINK_ERRORS after reset");
    expect_reg(RegUndeliverable, 32'h0, "UNDELIVERABLE after reset");
    expect_reg(RegAxiErrors, 32'h0, "AXI_ERRORS after reset");
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after reset");

    // exact counts
    pulse_events(3, 1'b1, 4'b0000, 1'b0, 1'b0, 1'b0);
    pulse_events(5, 1'b0, 4'b0000, 1'b1, 1'b0, 1'b0);
    pulse_events(7, 1'b0, 4'b0000, 1'b0, 1'b1, 1'b0);
    pulse_events(2, 1'b0, 4'b0000, 1'b0, 1'b0, 1'b1);
    for (int d = 0; d < NumDomains; d++) begin
      pulse_events(d + 1, 1'b0, NumDomains'(1) << d, 1'b0, 1'b0, 1'b0);
    end
    expect_reg(RegUndeliverable, 32'd3, "UNDELIVERABLE count");
    expect_reg(RegOverrun, 32'd5, "OVERRUN count");
    expect_reg(RegAxiErrors, {16'd2, 16'd7}, "AXI_ERRORS count");
    expect_reg(RegLinkErrors, 32'h0403_0201, "LINK_ERRORS count");
    read_reg(RegIntStatus, data);
    if (!data[IntOverrun]) fail("INT_STATUS.OVERRUN not set by an overrun");
    if (!data[IntLinkError]) fail("INT_STATUS.LINK_ERROR not set by a link error");
    write_reg(RegIntClear, 32'h0000_003F);
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after INT_CLEAR");

    // saturation, every counter at once
    pulse_events(32'h1_0000 + 16, 1'b1, 4'b1111, 1'b1, 1'b1, 1'b1);
    expect_reg(RegOverrun, 32'h0000_FFFF, "OVERRUN saturated");
    expect_reg(RegUndeliverable, 32'h0000_FFFF, "UNDELIVERABLE saturated");
    expect_reg(RegAxiErrors, 32'hFFFF_FFFF, "AXI_ERRORS saturated");
    expect_reg(RegLinkErrors, 32'hFFFF_FFFF, "LINK_ERRORS saturated");

    // one more event must not wrap
    pulse_events(1, 1'b1, 4'b1111, 1'b1, 1'b1, 1'b1);
    expect_reg(RegOverrun, 32'h0000_FFFF, "OVERRUN after one more event");
    expect_reg(RegUndeliverable, 32'h0000_FFFF, "UNDELIVERABLE after one more event");
    expect_reg(RegAxiErrors, 32'hFFFF_FFFF, "AXI_ERRORS after one more event");
    expect_reg(RegLinkErrors, 32'hFFFF_FFFF, "LINK_ERRORS after one more event");

    // the counters are read only
    transfer(1'b1, RegOverrun, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to OVERRUN without PSLVERR");
    expect_reg(RegOverrun, 32'h0000_FFFF, "OVERRUN after a refused write");
  endtask

  // Power failure counts per domain, saturating, read only, no interrupt
  task automatic test_power_fails();
    /*verilator no_inline_task*/
    logic [31:0] data;
    expect_reg(RegPowerFails, 32'h0, "POWER_FAILS after reset");
    for (int d = 0; d < NumDomains; d++) begin
      @(negedge clk);
      host_regs_power_fail_p = NumDomains'(1) << d;
      repeat (2 * d + 1) @(negedge clk);
      host_regs_power_fail_p = '0;
    end
    repeat (2) @(posedge clk);
    expect_reg(RegPowerFails, 32'h0705_0301, "POWER_FAILS count");
    expect_reg(RegLinkErrors, 32'h0, "LINK_ERRORS after power failures");
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after power failures");

    @(negedge clk);
    host_regs_link_error_p = 4'b0001;
    @(negedge clk);
    host_regs_link_error_p = '0;
    repeat (2) @(posedge clk);
    expect_reg(RegPowerFails, 32'h0705_0301, "POWER_FAILS after a link error");
    write_reg(RegIntClear, 32'h0000_003F);

    @(negedge clk);
    host_regs_power_fail_p = 4'b1111;
    repeat (300) @(negedge clk);
    host_regs_power_fail_p = '0;
    repeat (2) @(posedge clk);
    expect_reg(RegPowerFails, 32'hFFFF_FFFF, "POWER_FAILS saturated");
    read_reg(RegIntStatus, data);
    if (data != 32'h0) fail($sformatf("INT_STATUS 0x%08h after power failures", data));

    transfer(1'b1, RegPowerFails, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to POWER_FAILS without PSLVERR");
    expect_reg(RegPowerFails, 32'hFFFF_FFFF, "POWER_FAILS after a refused write");
  endtask

  // GROUP_STATUS fields and the saturating GROUP_LINK_ERRORS count, both read
  // only, with LINK_ERROR set by a group link error
  task automatic test_group_regs();
    /*verilator no_inline_task*/
    logic [31:0] data;
    expect_reg(RegGroupStatus, 32'h0, "GROUP_STATUS after reset");
    expect_reg(RegGroupLinkErrors, 32'h0, "GROUP_LINK_ERRORS after reset");

    @(negedge clk);
    sched_regs_group_status.active = 1'b1;
    sched_regs_group_status.state = GROUP_GO_WAIT;
    sched_regs_group_status.members = 4'b1101;
    sched_regs_group_status.in_group = 4'b0101;
    sched_regs_group_status.tag = 8'hA7;
    expect_reg(RegGroupStatus, 32'h00A7_05D5, "GROUP_STATUS fields");
    @(negedge clk);
    sched_regs_group_status.active = 1'b0;
    sched_regs_group_status.state = GROUP_IDLE;
    sched_regs_group_status.in_group = '0;
    expect_reg(RegGroupStatus, 32'h00A7_00D0, "GROUP_STATUS after the session");

    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      host_regs_group_link_error_p = 1'b1;
      @(negedge clk);
      host_regs_group_link_error_p = 1'b0;
    end
    repeat (2) @(posedge clk);
    expect_reg(RegGroupLinkErrors, 32'h0000_0003, "GROUP_LINK_ERRORS count");
    expect_reg(RegLinkErrors, 32'h0, "LINK_ERRORS after group link errors");
    expect_reg(RegIntStatus, 32'h0000_0020, "INT_STATUS.LINK_ERROR after group link errors");
    write_reg(RegIntClear, 32'h0000_0020);

    @(negedge clk);
    host_regs_group_link_error_p = 1'b1;
    repeat (300) @(negedge clk);
    host_regs_group_link_error_p = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(RegGroupLinkErrors, 32'h0000_00FF, "GROUP_LINK_ERRORS saturated");

    transfer(1'b1, RegGroupLinkErrors, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to GROUP_LINK_ERRORS without PSLVERR");
    transfer(1'b1, RegGroupStatus, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to GROUP_STATUS without PSLVERR");
    expect_reg(RegGroupLinkErrors, 32'h0000_00FF, "GROUP_LINK_ERRORS after a refused write");
  endtask

  // SCAN_EN_ONE_CYCLE gives the parameter of each instance, and LAUNCH_SKIPS
  // counts skip pulses, saturates, refuses writes and clears at rst_n
  task automatic test_launch_regs();
    /*verilator no_inline_task*/
    logic [31:0] data;
    expect_both(RegScanEnOneCycle, 32'h0000_000F, 32'(ParamScanEnOneCycle),
                "SCAN_EN_ONE_CYCLE");
    expect_both(RegLaunchSkips, 32'h0, 32'h0, "LAUNCH_SKIPS after reset");

    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      sched_regs_launch_skip_p = 1'b1;
      @(negedge clk);
      sched_regs_launch_skip_p = 1'b0;
      repeat (n) @(negedge clk);
    end
    repeat (2) @(posedge clk);
    expect_both(RegLaunchSkips, 32'h0000_0005, 32'h0, "LAUNCH_SKIPS count");

    // back-to-back pulses count one each
    @(negedge clk);
    sched_regs_launch_skip_p = 1'b1;
    repeat (3) @(negedge clk);
    sched_regs_launch_skip_p = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(RegLaunchSkips, 32'h0000_0008, "LAUNCH_SKIPS after three pulses in a row");
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after launch skips");
    expect_reg(RegAlarmStatus, 32'h0, "ALARM_STATUS after launch skips");

    transfer(1'b1, RegLaunchSkips, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to LAUNCH_SKIPS without PSLVERR");
    transfer(1'b1, RegScanEnOneCycle, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write to SCAN_EN_ONE_CYCLE without PSLVERR");
    expect_reg(RegLaunchSkips, 32'h0000_0008, "LAUNCH_SKIPS after a refused write");
    expect_both(RegScanEnOneCycle, 32'h0000_000F, 32'(ParamScanEnOneCycle),
                "SCAN_EN_ONE_CYCLE after a refused write");

    @(negedge clk);
    sched_regs_launch_skip_p = 1'b1;
    repeat (65600) @(negedge clk);
    sched_regs_launch_skip_p = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(RegLaunchSkips, 32'h0000_FFFF, "LAUNCH_SKIPS saturated");
    @(negedge clk);
    sched_regs_launch_skip_p = 1'b1;
    @(negedge clk);
    sched_regs_launch_skip_p = 1'b0;
    expect_reg(RegLaunchSkips, 32'h0000_FFFF, "LAUNCH_SKIPS held at saturation");

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    expect_both(RegLaunchSkips, 32'h0, 32'h0, "LAUNCH_SKIPS after rst_n");
    expect_both(RegScanEnOneCycle, 32'h0000_000F, 32'(ParamScanEnOneCycle),
                "SCAN_EN_ONE_CYCLE after rst_n");
  endtask

  // CTRL.CLEAR_REFUSED clears the sticky STATUS bit and gives no start or abort
  task automatic test_clear_refused();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned abort_pulses;
    @(negedge clk);
    sched_regs_start_refused_p = 1'b1;
    @(negedge clk);
    sched_regs_start_refused_p = 1'b0;
    repeat (2) @(posedge clk);
    read_reg(RegStatus, data);
    if (!data[StatusStartRefused]) fail("STATUS.START_REFUSED not set by a refused start");
    read_reg(RegIntStatus, data);
    if (!data[IntStartRefused]) fail("INT_STATUS.START_REFUSED not set by a refused start");
    repeat (20) @(posedge clk);
    read_reg(RegStatus, data);
    if (!data[StatusStartRefused]) fail("STATUS.START_REFUSED not sticky");
    abort_pulses = 0;
    fork
      write_reg(RegCtrl, 32'h0000_0004);
      repeat (6) begin
        @(posedge clk);
        if (regs_sched_sw_abort_p) abort_pulses++;
      end
    join
    read_reg(RegStatus, data);
    if (data[StatusStartRefused]) fail("STATUS.START_REFUSED not cleared by CTRL.CLEAR_REFUSED");
    if (start_pulses != 0 || abort_pulses != 0) fail("CLEAR_REFUSED gave a start or abort pulse");
    read_reg(RegIntStatus, data);
    if (!data[IntStartRefused]) fail("INT_STATUS.START_REFUSED cleared by CTRL");
    expect_reg(RegCtrl, 32'h0, "CTRL read");
  endtask

  // ALARM_STATUS.PROGRAM, fc_alarm and ALARM_CLEAR
  task automatic test_alarm_clear();
    /*verilator no_inline_task*/
    logic [31:0] data;
    if (fc_alarm) fail("fc_alarm high after reset");
    @(negedge clk);
    sched_regs_prog_end_p = 1'b1;
    sched_regs_prog_result = PROG_FAIL;
    sched_regs_prog_alarm_p = 1'b1;
    @(negedge clk);
    sched_regs_prog_end_p = 1'b0;
    sched_regs_prog_alarm_p = 1'b0;
    repeat (3) @(posedge clk);
    read_reg(RegAlarmStatus, data);
    if (data != (32'h1 << AlarmProgram)) begin
      fail($sformatf("ALARM_STATUS 0x%08h after a failed program", data));
    end
    if (!fc_alarm) fail("fc_alarm low with ALARM_STATUS.PROGRAM set");
    read_reg(RegStatus, data);
    if (data[14:12] != 3'(PROG_FAIL)) fail("STATUS.PROG_RESULT not FAIL");

    // clearing the other bit changes nothing
    write_reg(RegAlarmClear, 32'h1 << AlarmParity);
    repeat (2) @(posedge clk);
    read_reg(RegAlarmStatus, data);
    if (!data[AlarmProgram]) fail("ALARM_STATUS.PROGRAM cleared by the PARITY clear bit");
    if (!fc_alarm) fail("fc_alarm fell without its clear");

    write_reg(RegAlarmClear, 32'h1 << AlarmProgram);
    repeat (2) @(posedge clk);
    expect_reg(RegAlarmStatus, 32'h0, "ALARM_STATUS after ALARM_CLEAR");
    if (fc_alarm) fail("fc_alarm high after ALARM_CLEAR");
    expect_reg(RegAlarmClear, 32'h0, "ALARM_CLEAR read");
  endtask

  // A flipped parity bit of each protected register in turn
  task automatic parity_case(input int unsigned index, input int unsigned byte_index);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [31:0] value;
    logic [11:0] address;
    address = ProtectedAddr[index];
    value = $urandom & ProtectedMask[index];
    write_reg(address, value);
    write_reg(RegIntEnable, 32'h1 << IntParity);
    if (index == IntEnableIndex) value = 32'h1 << IntParity;
    repeat (2) @(posedge clk);
    expect_reg(RegParityStatus, 32'h0, $sformatf("PARITY_STATUS before the flip of %0d", index));
    if (fc_alarm || irq) fail("fc_alarm or irq high before the flip");

    write_reg(RegParityTest, ParityFlip | (32'(byte_index) << 4) | 32'(index));
    repeat (3) @(posedge clk);
    expect_reg(RegParityStatus, 32'h1 << index, $sformatf("PARITY_STATUS after the flip of %0d",
                                                          index));
    read_reg(RegIntStatus, data);
    if (!data[IntParity]) fail($sformatf("INT_STATUS.PARITY not set by register %0d", index));
    read_reg(RegAlarmStatus, data);
    if (!data[AlarmParity]) fail($sformatf("ALARM_STATUS.PARITY not set by register %0d", index));
    if (!fc_alarm) fail($sformatf("fc_alarm low with a parity error in register %0d", index));
    if (index != IntEnableIndex && !irq) fail($sformatf("irq low with a parity error in register %0d", index));
    expect_reg(address, value, $sformatf("value of register %0d after the flip", index));

    // the error persists, so clearing the status alone does not hold
    write_reg(RegAlarmClear, 32'h1 << AlarmParity);
    write_reg(RegIntClear, 32'h1 << IntParity);
    repeat (3) @(posedge clk);
    read_reg(RegAlarmStatus, data);
    if (!data[AlarmParity]) fail($sformatf("ALARM_STATUS.PARITY cleared while register %0d is bad",
                                           index));
    read_reg(RegIntStatus, data);
    if (!data[IntParity]) fail($sformatf("INT_STATUS.PARITY cleared while register %0d is bad",
                                         index));

    // a rewrite repairs the register, then the alarm and interrupt clear
    write_reg(address, value ^ (ProtectedMask[index] & 32'h0000_0001));
    if (index == IntEnableIndex) write_reg(RegIntEnable, 32'h1 << IntParity);
    repeat (3) @(posedge clk);
    expect_reg(RegParityStatus, 32'h0, $sformatf("PARITY_STATUS after rewriting register %0d",
                                                 index));
    write_reg(RegAlarmClear, 32'h1 << AlarmParity);
    write_reg(RegIntClear, 32'h1 << IntParity);
    repeat (3) @(posedge clk);
    expect_reg(RegAlarmStatus, 32'h0, $sformatf("ALARM_STATUS after repairing register %0d",
                                                index));
    expect_reg(RegIntStatus, 32'h0, $sformatf("INT_STATUS after repairing register %0d", index));
    if (fc_alarm) fail($sformatf("fc_alarm high after repairing register %0d", index));
    if (irq) fail($sformatf("irq high after repairing register %0d", index));
  endtask

  task automatic test_parity();
    /*verilator no_inline_task*/
    expect_reg(RegParityStatus, 32'h0, "PARITY_STATUS after reset");
    expect_reg(RegParityTest, 32'h0, "PARITY_TEST read");
    for (int unsigned index = 0; index < NumProtected; index++) parity_case(index, 0);

    // upper bytes of the wide registers
    parity_case(1, 3);
    parity_case(6, 2);
    parity_case(7, 1);
    parity_case(11, 1);
    parity_case(12, 1);
    parity_case(13, 3);
    parity_case(13, 1);
  endtask

  // Entries come out in order with all their fields, and overflow drops the newest
  task automatic test_fail_log();
    /*verilator no_inline_task*/
    logic [31:0] data;
    expect_reg(RegFailLog0, 32'h0, "FAIL_LOG0 empty");
    expect_reg(RegFailLog1, 32'h0, "FAIL_LOG1 empty");
    expect_reg(RegFailPop, 32'h0, "FAIL_POP read");
    for (int n = 0; n < 3; n++) push_fail(make_entry(n));
    repeat (2) @(posedge clk);
    read_reg(RegIntStatus, data);
    if (!data[IntFailLog]) fail("INT_STATUS.FAIL_LOG not set by an entry");
    for (int n = 0; n < 3; n++) begin
      check_head(make_entry(n), 3 - n, 1'b0, $sformatf("entry %0d", n));
      write_reg(RegFailPop, 32'h1);
    end
    expect_reg(RegFailLog0, 32'h0, "FAIL_LOG0 after popping all");

    // a pop of an empty log changes nothing
    write_reg(RegFailPop, 32'h1);
    expect_reg(RegFailLog1, 32'h0, "FAIL_LOG1 after a pop of an empty log");

    // 20 entries into 16 places
    for (int n = 0; n < FailLogEntries + 4; n++) push_fail(make_entry(10 + n));
    repeat (2) @(posedge clk);
    for (int n = 0; n < FailLogEntries; n++) begin
      check_head(make_entry(10 + n), (n == 0) ? FailLogEntries : FailLogEntries + 1 - n, 1'b1,
                 $sformatf("overflowed entry %0d", n));
      write_reg(RegFailPop, 32'h1);

      // one arrival after a removal is kept
      if (n == 0) begin
        push_fail(make_entry(99));
        read_reg(RegFailLog1, data);
        if (data[20:16] != 5'(FailLogEntries)) fail("entry after a pop from a full log dropped");
      end
    end
    check_head(make_entry(99), 1, 1'b1, "entry pushed after the first pop");
    write_reg(RegFailPop, 32'h1);
    expect_reg(RegFailLog0, 32'h0, "FAIL_LOG0 after draining an overflowed log");
    push_fail(make_entry(7));
    repeat (2) @(posedge clk);
    check_head(make_entry(7), 1, 1'b0, "first entry after the overflow was cleared");
  endtask

  // Error responses, write-only reads, reset values, masks, strobes and address bits
  task automatic test_apb_rules();
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [31:0] expected;
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];
    logic [11:0] write_only[$];

    unmapped = '{12'h03C, 12'h074, 12'h078, 12'h07C, 12'h08C, 12'h098, 12'h09C, 12'h0AC,
                 12'h0B0, 12'h0D8, 12'h0FC, 12'h144, 12'h180, 12'h800, 12'hFFC};
    foreach (unmapped[n]) begin
      transfer(1'b0, unmapped[n], '0, data, slverr_seen);
      if (!slverr_seen) fail($sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[n]));
      transfer(1'b1, unmapped[n], 32'hFFFF_FFFF, data, slverr_seen);
      if (!slverr_seen) fail($sformatf("write of unmapped 0x%03h without PSLVERR", unmapped[n]));
    end

    read_only = '{RegId, RegStatus, RegVerdict0, 12'h044, 12'h048, 12'h04C, RegOverrun,
                  RegLinkErrors, RegUndeliverable, RegAxiErrors, RegFailLog0, RegFailLog1,
                  RegFailLog2, RegFailLog3, RegIntStatus, RegAlarmStatus, RegParityStatus,
                  RegAuthStatus, RegRepairStatus, RegMemFlags, RegLaunchSkips, RegChainLog0,
                  RegChainLog0 + 12'h01C, RegChainLog0 + 12'h03C, RegChainStatus};
    foreach (read_only[n]) begin
      transfer(1'b1, read_only[n], 32'hFFFF_FFFF, data, slverr_seen);
      if (!slverr_seen) fail($sformatf("write of read-only 0x%03h without PSLVERR", read_only[n]));
      transfer(1'b0, read_only[n], '0, data, slverr_seen);
      if (slverr_seen) fail($sformatf("read of 0x%03h answered PSLVERR", read_only[n]));
      expected = (read_only[n] == RegId) ? IdValue : 32'h0;
      if (data !== expected) begin
        fail($sformatf("0x%03h reads 0x%08h after a refused write", read_only[n], data));
      end
    end
    if (irq || fc_alarm) fail("irq or fc_alarm after writes to read-only registers");
    transfer(1'b1, RegScanEnOneCycle, 32'h0, data, slverr_seen);
    if (!slverr_seen) fail("write of read-only SCAN_EN_ONE_CYCLE without PSLVERR");
    expect_reg(RegScanEnOneCycle, 32'h0000_000F, "SCAN_EN_ONE_CYCLE after a refused write");

    write_only = '{RegCtrl, RegFailPop, RegIntClear, RegAlarmClear, RegParityTest, RegRepairReq};
    foreach (write_only[n]) expect_reg(write_only[n], 32'h0, "write-only register read");

    // reset values, then all ones reads back the writable bits
    for (int unsigned index = 0; index < NumProtected; index++) begin
      expect_reg(ProtectedAddr[index], ProtectedReset[index], "reset value");
    end
    for (int unsigned index = 0; index < NumProtected; index++) begin
      write_reg(ProtectedAddr[index], 32'hFFFF_FFFF);
      expect_reg(ProtectedAddr[index], ProtectedMask[index], "all ones written");
      write_reg(ProtectedAddr[index], 32'h0);
      expect_reg(ProtectedAddr[index], 32'h0, "zero written");
    end
    write_reg(RegIntEnable, 32'h0);

    // byte strobes
    write_reg(RegBaseSw, 32'h1122_3340);
    for (int strobe = 0; strobe < 16; strobe++) begin
      write_reg(RegBaseSw, 32'h1122_3340);
      transfer_strobe(1'b1, RegBaseSw, 32'hAABB_CCC0, 4'(strobe), data, slverr_seen);
      if (slverr_seen) fail("strobed write answered PSLVERR");
      expected = 32'h1122_3340;
      if (strobe[0]) expected[7:0] = 8'hC0;
      if (strobe[1]) expected[15:8] = 8'hCC;
      if (strobe[2]) expected[23:16] = 8'hBB;
      if (strobe[3]) expected[31:24] = 8'hAA;
      expect_reg(RegBaseSw, expected, $sformatf("BASE_SW after strobe 0x%0h", strobe));
      if (regs_sched_cfg.program_base[TRIG_SW] !== expected) begin
        fail($sformatf("program base output 0x%08h after strobe 0x%0h",
                       regs_sched_cfg.program_base[TRIG_SW], strobe));
      end
    end
    expect_reg(RegParityStatus, 32'h0, "PARITY_STATUS after strobed writes");

    // address bits 1:0 are ignored
    write_reg(RegTimerPeriod | 12'h003, 32'h00AB_CDEF);
    expect_reg(RegTimerPeriod | 12'h002, 32'h00AB_CDEF, "TIMER_PERIOD through address bits 1:0");
    expect_reg(RegId | 12'h001, IdValue, "ID through address bit 0");
    if (regs_sched_cfg.timer_period !== 24'hAB_CDEF) fail("timer period output not updated");
  endtask

  // Verdict per domain with its wrapping session count
  task automatic report_verdicts(input int unsigned domain, input int unsigned count,
                                 input logic [2:0] verdict);
    /*verilator no_inline_task*/
    @(negedge clk);
    sched_regs_verdict_p = 1'b1;
    sched_regs_verdict_domain = DomIdxW'(domain);
    sched_regs_verdict = verdict_e'(verdict);
    repeat (count) @(negedge clk);
    sched_regs_verdict_p = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // INJECT.ARM cleared by the host, alone and against an APB write
  task automatic inject_done_during_write(input logic [31:0] data, input logic [3:0] strobe);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    fork
      begin
        transfer_strobe(1'b1, RegInject, data, strobe, unused, slverr_seen);
        if (slverr_seen) fail("INJECT write answered PSLVERR");
      end
      begin
        repeat (2) @(negedge clk);
        host_regs_inject_done_p = 1'b1;
        @(negedge clk);
        host_regs_inject_done_p = 1'b0;
      end
    join
  endtask

  task automatic test_inject_verdict();
    /*verilator no_inline_task*/
    for (int d = 0; d < NumDomains; d++) begin
      expect_reg(RegVerdict0 + 12'(4 * d), 32'h0, "VERDICT reset");
    end
    report_verdicts(1, 3, 3'd2);
    report_verdicts(2, 1, 3'd5);
    report_verdicts(3, 2, 3'd4);
    report_verdicts(3, 1, 3'd1);
    expect_reg(RegVerdict0, 32'h0, "VERDICT0 with no report");
    expect_reg(RegVerdict0 + 12'h4, {16'd3, 16'd2}, "VERDICT1");
    expect_reg(RegVerdict0 + 12'h8, {16'd1, 16'd5}, "VERDICT2");
    expect_reg(RegVerdict0 + 12'hC, {16'd3, 16'd1}, "VERDICT3");
    report_verdicts(0, 32'h1_0000 + 2, 3'd3);
    expect_reg(RegVerdict0, {16'd2, 16'd3}, "VERDICT0 after the session count wrapped");

    write_reg(RegInject, 32'h0000_05A1);
    expect_reg(RegInject, 32'h0000_05A1, "INJECT armed");
    @(negedge clk);
    host_regs_inject_done_p = 1'b1;
    @(negedge clk);
    host_regs_inject_done_p = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(RegInject, 32'h0000_05A0, "INJECT after the error was injected");

    // byte 0 written in the same cycle keeps the written value
    write_reg(RegInject, 32'h0000_05A1);
    inject_done_during_write(32'h0000_0371, 4'b0001);
    expect_reg(RegInject, 32'h0000_0571, "INJECT byte 0 written with the injection");

    // only byte 1 written, so both take effect
    inject_done_during_write(32'h0000_0C00, 4'b0010);
    expect_reg(RegInject, 32'h0000_0C70, "INJECT byte 1 written with the injection");
    expect_reg(RegParityStatus, 32'h0, "PARITY_STATUS after the hardware updates of INJECT");
  endtask

  // Repair registers: reset values from the parameters, fields and request pulses
  task automatic expect_both(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] expected_param, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    read_reg(address, data);
    if (data !== expected) begin
      fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, address, data, expected));
    end
    if (last_param_rdata !== expected_param || last_param_slverr) begin
      fail($sformatf("%s: second instance 0x%03h read 0x%08h, expected 0x%08h", what, address,
                     last_param_rdata, expected_param));
    end
  endtask

  task automatic test_repair_regs();
    /*verilator no_inline_task*/
    logic [31:0] data;

    // reset values of both instances and their outputs
    expect_both(RegRepairBase, 32'h0, ParamRepairBase & 32'hFFFF_FF80, "REPAIR_BASE reset");
    expect_both(RegRepairAutoEn, 32'h0, 32'(ParamRepairAuto), "REPAIR_AUTO_EN reset");
    expect_both(RegRepairWeight, 32'h10, 32'h10, "REPAIR_WEIGHT reset");
    expect_both(RegParityStatus, 32'h0, 32'h0, "PARITY_STATUS with parameter reset values");
    if (regs_sched_cfg.repair_base !== 32'h0 || regs_sched_cfg.repair_auto_enable !== '0 ||
        regs_sched_cfg.repair_weight !== 8'h10)
      fail("repair configuration outputs after reset");
    if (param_sched_cfg.repair_base !== (ParamRepairBase & 32'hFFFF_FF80) ||
        param_sched_cfg.repair_auto_enable !== ParamRepairAuto ||
        param_sched_cfg.repair_weight !== 8'h10)
      fail("repair configuration outputs of the second instance after reset");
    if (param_irq || param_fc_alarm) fail("irq or fc_alarm of the second instance after reset");

    // written fields reach the scheduler
    write_reg(RegRepairBase, 32'h1234_5FFF);
    write_reg(RegRepairAutoEn, 32'hFFFF_FFF5);
    write_reg(RegRepairWeight, 32'h0000_01A7);
    expect_reg(RegRepairBase, 32'h1234_5F80, "REPAIR_BASE written");
    expect_reg(RegRepairAutoEn, 32'h5, "REPAIR_AUTO_EN written");
    expect_reg(RegRepairWeight, 32'hA7, "REPAIR_WEIGHT written");
    if (regs_sched_cfg.repair_base !== 32'h1234_5F80 ||
        regs_sched_cfg.repair_auto_enable !== 4'h5 || regs_sched_cfg.repair_weight !== 8'hA7)
      fail("repair configuration outputs after writes");

    // REPAIR_REQ gives one pulse per written 1 and reads as zero
    write_reg(RegRepairReq, 32'hFFFF_FFF6);
    repeat (4) @(posedge clk);
    for (int d = 0; d < NumDomains; d++) begin
      if (repair_req_pulses[d] != ((d == 0 || d == 3) ? 0 : 1))
        fail($sformatf("%0d repair request pulses on domain %0d", repair_req_pulses[d], d));
    end
    write_reg(RegRepairReq, 32'h0000_0009);
    transfer_strobe(1'b1, RegRepairReq, 32'h0000_000F, 4'b0010, data, slverr_seen);
    repeat (4) @(posedge clk);
    for (int d = 0; d < NumDomains; d++) begin
      if (repair_req_pulses[d] != 1)
        fail($sformatf("%0d repair request pulses on domain %0d after the second write",
                       repair_req_pulses[d], d));
    end
    if (param_repair_req_p !== '0) fail("repair request of the second instance");
    expect_reg(RegRepairReq, 32'h0, "REPAIR_REQ read");

    // REPAIR_STATUS: done, pending and the last verdict of every domain
    @(negedge clk);
    dom_repair_done = 4'b0110;
    sched_regs_repair_pending = 4'b1001;
    expect_reg(RegRepairStatus, 32'h0000_0096, "REPAIR_STATUS done and pending");
    report_repair(0, VERDICT_PASS);
    report_repair(2, VERDICT_ERROR);
    report_repair(3, VERDICT_ABORT);
    report_repair(2, VERDICT_FAIL);
    expect_reg(RegRepairStatus, {12'h0, 3'd3, 3'd2, 3'd0, 3'd1, 8'h96},
               "REPAIR_STATUS verdicts");
    transfer(1'b1, RegRepairStatus, 32'hFFFF_FFFF, data, slverr_seen);
    if (!slverr_seen) fail("write to REPAIR_STATUS without PSLVERR");

    // MEM_FLAGS: set by the ENDED word, cleared at the next admission
    mem_flags(1, 8'hA5);
    mem_flags(3, 8'h3C);
    expect_reg(RegMemFlags, 32'h3C00_A500, "MEM_FLAGS after two sessions");
    @(negedge clk);
    sched_regs_mem_flags_clear_p = 4'b0010;
    @(negedge clk);
    sched_regs_mem_flags_clear_p = '0;
    expect_reg(RegMemFlags, 32'h3C00_0000, "MEM_FLAGS after the admission on domain 1");
    mem_flags(0, 8'h01);
    expect_reg(RegMemFlags, 32'h3C00_0001, "MEM_FLAGS after a session on domain 0");
    expect_reg(RegParityStatus, 32'h0, "PARITY_STATUS after the repair register writes");
  endtask

  task automatic report_repair(input int unsigned domain, input verdict_e verdict);
    /*verilator no_inline_task*/
    @(negedge clk);
    sched_regs_repair_p = 1'b1;
    sched_regs_repair_domain = DomIdxW'(domain);
    sched_regs_repair_verdict = verdict;
    @(negedge clk);
    sched_regs_repair_p = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic mem_flags(input int unsigned domain, input logic [NumMemories-1:0] flags);
    /*verilator no_inline_task*/
    @(negedge clk);
    sched_regs_mem_flags_p = 1'b1;
    sched_regs_mem_flags_domain = DomIdxW'(domain);
    sched_regs_mem_flags = flags;
    @(negedge clk);
    sched_regs_mem_flags_p = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // REPAIR_FAIL and POWER_RETURN interrupts and alarms
  task automatic test_repair_events();
    /*verilator no_inline_task*/
    logic [31:0] data;

    // a passing or aborted repair raises nothing
    report_repair(1, VERDICT_PASS);
    report_repair(2, VERDICT_ABORT);
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after PASS and ABORT repairs");
    expect_reg(RegAlarmStatus, 32'h0, "ALARM_STATUS after PASS and ABORT repairs");
    if (fc_alarm) fail("fc_alarm after PASS and ABORT repairs");

    // FAIL and ERROR set REPAIR_FAIL and the REPAIR alarm
    report_repair(3, VERDICT_FAIL);
    expect_reg(RegIntStatus, 32'h1 << IntRepairFail, "INT_STATUS after a failed repair");
    expect_reg(RegAlarmStatus, 32'h1 << AlarmRepair, "ALARM_STATUS after a failed repair");
    if (!fc_alarm) fail("fc_alarm low after a failed repair");
    if (irq) fail("irq high with REPAIR_FAIL not enabled");
    write_reg(RegIntEnable, 32'h1 << IntRepairFail);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq low with REPAIR_FAIL set and enabled");
    write_reg(RegIntClear, 32'h1 << IntRepairFail);
    write_reg(RegAlarmClear, 32'h1 << AlarmRepair);
    repeat (2) @(posedge clk);
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS after clearing REPAIR_FAIL");
    expect_reg(RegAlarmStatus, 32'h0, "ALARM_STATUS after clearing REPAIR");
    if (irq || fc_alarm) fail("irq or fc_alarm after clearing the repair bits");
    report_repair(0, VERDICT_ERROR);
    expect_reg(RegIntStatus, 32'h1 << IntRepairFail, "INT_STATUS after a repair ERROR");
    expect_reg(RegAlarmStatus, 32'h1 << AlarmRepair, "ALARM_STATUS after a repair ERROR");

    // a clear in the cycle of the event keeps the bit
    fork
      write_reg(RegAlarmClear, 32'h1 << AlarmRepair);
      begin
        @(negedge clk);
        @(negedge clk);
        sched_regs_repair_p = 1'b1;
        sched_regs_repair_domain = 2'd1;
        sched_regs_repair_verdict = VERDICT_FAIL;
        @(negedge clk);
        sched_regs_repair_p = 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    expect_reg(RegAlarmStatus, 32'h1 << AlarmRepair, "ALARM_STATUS.REPAIR with its clear");
    write_reg(RegIntClear, 32'hFF);
    write_reg(RegAlarmClear, 32'hF);

    // power return of any domain
    for (int d = 0; d < NumDomains; d++) begin
      @(negedge clk);
      sched_regs_power_return_p = NumDomains'(1) << d;
      @(negedge clk);
      sched_regs_power_return_p = '0;
      repeat (2) @(posedge clk);
      expect_reg(RegIntStatus, 32'h1 << IntPowerReturn,
                 $sformatf("INT_STATUS after a power return of domain %0d", d));
      expect_reg(RegAlarmStatus, 32'h1 << AlarmPowerReturn,
                 $sformatf("ALARM_STATUS after a power return of domain %0d", d));
      write_reg(RegIntEnable, 32'h1 << IntPowerReturn);
      repeat (2) @(posedge clk);
      if (!irq) fail("irq low with POWER_RETURN set and enabled");
      write_reg(RegIntEnable, 32'h0);
      write_reg(RegIntClear, 32'h1 << IntPowerReturn);
      write_reg(RegAlarmClear, 32'h1 << AlarmPowerReturn);
      repeat (2) @(posedge clk);
      expect_reg(RegIntStatus, 32'h0, "INT_STATUS after clearing POWER_RETURN");
      expect_reg(RegAlarmStatus, 32'h0, "ALARM_STATUS after clearing POWER_RETURN");
    end
    if (fc_alarm || irq) fail("fc_alarm or irq after all clears");

    // bits above the interrupt and alarm fields ignore writes
    write_reg(RegIntEnable, 32'hFFFF_FFFF);
    expect_reg(RegIntEnable, 32'h0000_01FF, "INT_ENABLE all ones");
    write_reg(RegIntEnable, 32'h0);
    read_reg(RegAlarmStatus, data);
    if (data != 32'h0) fail("ALARM_STATUS set by INT_ENABLE writes");
  endtask

  // ==========================================================================
  // Chain log reference model
  // ==========================================================================

  // Each logged entry keeps its own vector, and the chain log level is the
  // number of flagged entries, so a vector cannot move to another entry here
  fail_log_entry_t      model_entries[$];
  logic [NumChains-1:0] model_vectors[$];
  logic                 model_fail_overflow;
  logic                 model_chain_overflow;
  logic                 model_chain_int;
  logic                 model_ready;
  logic [         31:0] model_rdata;
  int unsigned          model_pop_arrivals;
  int unsigned          model_vectors_dropped;
  int unsigned          model_entries_dropped;

  function automatic int unsigned model_chain_level();
    int unsigned level;
    level = 0;
    foreach (model_entries[i]) if (model_entries[i].chain) level++;
    return level;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] address);
    fail_log_entry_t head;
    logic            valid;
    logic [    31:0] data;
    valid = (model_entries.size() != 0);
    head  = valid ? model_entries[0] : '0;
    data  = '0;
    if (address[11:6] == RegChainLog0[11:6]) begin
      if (valid && head.chain) data = model_vectors[0][32*address[5:2]+:32];
    end else begin
      case (address)
        RegFailLog0: begin
          data[31] = valid;
          data[30] = model_fail_overflow;
          if (valid) begin
            data[29]    = head.kind;
            data[28]    = head.chain;
            data[25:24] = head.domain;
            data[15:0]  = head.entry.window_index;
          end
        end
        RegFailLog1: begin
          data[20:16] = 5'(model_entries.size());
          if (valid) data[15:0] = head.entry.last_pattern;
        end
        RegFailLog2:    if (valid) data = head.entry.signature[31:0];
        RegFailLog3:    if (valid) data = head.entry.signature[63:32];
        RegChainStatus: data = {23'h0, model_chain_overflow, 5'h0, 3'(model_chain_level())};
        RegIntStatus:   data[IntChainOverflow] = model_chain_int;
        default:        data = 'x;
      endcase
    end
    return data;
  endfunction

  // Read data is taken from the state before the edge that ends the setup
  // phase, and writes act at the edge that ends the access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_entries.delete();
      model_vectors.delete();
      model_fail_overflow  = 1'b0;
      model_chain_overflow = 1'b0;
      model_chain_int      = 1'b0;
      model_ready          = 1'b0;
    end else begin
      logic [11:0] address;
      logic        write_done;
      logic        pop;
      logic        head_flagged;
      logic        fail_room;
      logic        chain_room;
      logic        taken;
      logic        kept;
      fail_log_entry_t entry;

      address = {apb_paddr[11:2], 2'b00};
      if (apb_psel && (!apb_penable || !model_ready)) model_rdata = model_read(address);

      write_done   = apb_psel && apb_penable && apb_pwrite && model_ready;
      pop          = write_done && (address == RegFailPop) && apb_pstrb[0] && apb_pwdata[0] &&
                     (model_entries.size() != 0);
      head_flagged = 1'b0;
      if (pop) head_flagged = model_entries[0].chain;

      fail_room  = (model_entries.size() < FailLogEntries) || pop;
      chain_room = (model_chain_level() < ChainLogEntries) || head_flagged;
      taken      = sched_regs_fail_valid_p && fail_room;
      kept       = taken && sched_regs_fail.chain && chain_room;

      if (pop && sched_regs_fail_valid_p) model_pop_arrivals++;
      if (sched_regs_fail_valid_p && !taken) begin
        model_fail_overflow = 1'b1;
        if (sched_regs_fail.chain) model_entries_dropped++;
      end
      if (write_done && (address == RegIntClear) && apb_pstrb[1] && apb_pwdata[IntChainOverflow])
        model_chain_int = 1'b0;
      if (taken && sched_regs_fail.chain && !kept) begin
        model_chain_overflow = 1'b1;
        model_chain_int      = 1'b1;
        model_vectors_dropped++;
      end

      if (pop) begin
        void'(model_entries.pop_front());
        void'(model_vectors.pop_front());
      end
      if (taken) begin
        entry       = sched_regs_fail;
        entry.chain = kept;
        model_entries.push_back(entry);
        model_vectors.push_back(kept ? sched_regs_chain : '0);
      end

      if (model_entries.size() == 0) model_fail_overflow = 1'b0;
      if (model_chain_level() == 0) model_chain_overflow = 1'b0;
      model_ready = 1'b1;
    end
  end

  // ==========================================================================
  // Chain log stimulus and checks
  // ==========================================================================

  function automatic logic [NumChains-1:0] random_vector();
    logic [NumChains-1:0] vector;
    for (int w = 0; w < NumChains / 32; w++) vector[32*w+:32] = $urandom;
    return vector;
  endfunction

  function automatic fail_log_entry_t chain_entry(input int unsigned n, input logic flagged);
    fail_log_entry_t entry;
    entry = fail_log_entry_t'({$urandom, $urandom, $urandom, $urandom});
    entry.kind = 1'b0;
    entry.chain = flagged;
    entry.entry.window_index = WindowW'(16'h2000 + n);
    return entry;
  endfunction

  // The vector port carries other data outside the entry's cycle
  task automatic drive_arrival(input logic valid, input fail_log_entry_t entry,
                               input logic [NumChains-1:0] vector);
    sched_regs_fail_valid_p = valid;
    sched_regs_fail = entry;
    sched_regs_chain = (valid && entry.chain) ? vector : random_vector();
  endtask

  task automatic push_chain(input int unsigned n, input logic flagged);
    /*verilator no_inline_task*/
    @(negedge clk);
    drive_arrival(1'b1, chain_entry(n, flagged), random_vector());
    @(negedge clk);
    drive_arrival(1'b0, '0, '0);
  endtask

  // The arrival is sampled at the edge that ends the access phase of the pop
  task automatic push_chain_with_pop(input int unsigned n, input logic flagged);
    /*verilator no_inline_task*/
    int unsigned met;
    met = model_pop_arrivals;
    fork
      write_reg(RegFailPop, 32'h1);
      begin
        repeat (2) @(negedge clk);
        drive_arrival(1'b1, chain_entry(n, flagged), random_vector());
        @(negedge clk);
        drive_arrival(1'b0, '0, '0);
      end
    join
    if (model_pop_arrivals != met + 1) fail("FAIL_POP and the arrival did not meet");
  endtask

  task automatic check_model(input logic [11:0] address, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [31:0] mask;
    read_reg(address, data);
    mask = (address == RegIntStatus) ? ~(32'h1 << IntFailLog) : '1;
    if ((data & mask) !== (model_rdata & mask)) begin
      fail($sformatf("%s: 0x%03h read 0x%08h, model 0x%08h", what, address, data, model_rdata));
    end
  endtask

  task automatic check_chain_state(input string what);
    /*verilator no_inline_task*/
    check_model(RegFailLog0, what);
    check_model(RegFailLog1, what);
    check_model(RegFailLog2, what);
    check_model(RegFailLog3, what);
    check_model(RegChainStatus, what);
    check_model(RegIntStatus, what);
    for (int w = 0; w < NumChains / 32; w++) begin
      check_model(RegChainLog0 + 12'(4 * w), $sformatf("%s CHAIN_LOG%0d", what, w));
    end
  endtask

  task automatic drain_chain(input string what);
    /*verilator no_inline_task*/
    int unsigned n;
    n = 0;
    while (model_entries.size() != 0) begin
      check_chain_state($sformatf("%s entry %0d", what, n));
      write_reg(RegFailPop, 32'h1);
      n++;
    end
    check_chain_state($sformatf("%s drained", what));
  endtask

  task automatic fill_fail_log(input int unsigned first, input int unsigned count,
                               input logic [31:0] flags);
    /*verilator no_inline_task*/
    for (int unsigned n = 0; n < count; n++) push_chain(first + n, flags[n]);
  endtask

  task automatic test_chain_log();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned dropped;

    check_chain_state("empty");

    // flagged entries with unflagged ones between them
    fill_fail_log(0, 6, 32'b10_1101);
    repeat (2) @(posedge clk);
    if (model_chain_level() != 4) fail("stimulus did not give four vectors");
    drain_chain("mixed");

    // fail log full and chain log not: the flagged arrival goes with its vector
    fill_fail_log(10, FailLogEntries, 32'h0000_8001);
    push_chain(30, 1'b1);
    push_chain(31, 1'b1);
    if (model_entries_dropped != 2) fail("flagged entries not dropped on a full fail log");
    check_chain_state("fail log full");
    write_reg(RegFailPop, 32'h1);
    push_chain(32, 1'b1);
    drain_chain("after the full fail log");

    // chain log full and fail log not: the entry is logged without its vector
    fill_fail_log(40, ChainLogEntries, 32'hF);
    push_chain(44, 1'b0);
    push_chain(45, 1'b1);
    push_chain(46, 1'b1);
    if (model_vectors_dropped != 2) fail("vectors not dropped on a full chain log");
    check_chain_state("chain log full");
    write_reg(RegIntEnable, 32'h1 << IntChainOverflow);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq low with CHAIN_OVERFLOW set and enabled");
    expect_reg(RegParityStatus, 32'h0, "PARITY_STATUS with CHAIN_OVERFLOW enabled");

    // the clear bit sits in byte 1
    transfer_strobe(1'b1, RegIntClear, 32'h1 << IntChainOverflow, 4'b0001, data, slverr_seen);
    if (slverr_seen) fail("INT_CLEAR write answered PSLVERR");
    check_model(RegIntStatus, "INT_CLEAR with byte 0 strobed");
    transfer_strobe(1'b1, RegIntClear, 32'h1 << IntChainOverflow, 4'b0010, data, slverr_seen);
    if (slverr_seen) fail("INT_CLEAR write answered PSLVERR");
    check_model(RegIntStatus, "INT_CLEAR with byte 1 strobed");
    repeat (2) @(posedge clk);
    if (irq) fail("irq high after CHAIN_OVERFLOW was cleared");
    write_reg(RegIntEnable, 32'h0);

    // a vector kept after one pop, and OVERFLOW held until the chain log is empty
    write_reg(RegFailPop, 32'h1);
    push_chain(47, 1'b1);
    push_chain(48, 1'b0);
    drain_chain("after the full chain log");

    // registers of the chain log refuse writes
    transfer(1'b1, RegChainLog0 + 12'h014, 32'hFFFF_FFFF, data, slverr_seen);
    if (!slverr_seen) fail("write to CHAIN_LOG5 without PSLVERR");
    transfer(1'b1, RegChainStatus, 32'hFFFF_FFFF, data, slverr_seen);
    if (!slverr_seen) fail("write to CHAIN_STATUS without PSLVERR");

    // FAIL_POP in the arrival cycle on a full fail log
    fill_fail_log(50, FailLogEntries, 32'h0000_0006);
    push_chain_with_pop(66, 1'b1);
    check_chain_state("pop with an arrival on a full fail log");
    drain_chain("pop with an arrival on a full fail log");

    // FAIL_POP in the arrival cycle on a full chain log
    fill_fail_log(70, ChainLogEntries + 2, 32'h0000_000F);
    push_chain_with_pop(76, 1'b1);
    check_chain_state("pop with an arrival on a full chain log");
    drain_chain("pop with an arrival on a full chain log");

    // both logs full, with a flagged head and then with an unflagged one
    fill_fail_log(80, FailLogEntries, 32'h0000_000F);
    dropped = model_vectors_dropped;
    push_chain_with_pop(96, 1'b1);
    if (model_vectors_dropped != dropped) fail("vector dropped with a flagged head popped");
    check_chain_state("pop of a flagged head on both full logs");
    drain_chain("pop of a flagged head on both full logs");
    fill_fail_log(100, FailLogEntries, 32'h0000_001E);
    push_chain_with_pop(116, 1'b1);
    if (model_vectors_dropped != dropped + 1) fail("vector kept with an unflagged head popped");
    check_chain_state("pop of an unflagged head on both full logs");
    drain_chain("pop of an unflagged head on both full logs");

    test_chain_reset();
    test_chain_random();
  endtask

  // Reset in mid traffic, with an arrival and a read in the first cycle after it
  task automatic test_chain_reset();
    /*verilator no_inline_task*/
    fill_fail_log(200, ChainLogEntries + 1, 32'h1F);
    fork
      begin
        for (int n = 0; n < 12; n++) begin
          @(negedge clk);
          drive_arrival(1'b1, chain_entry(210 + n, !n[0]), random_vector());
        end
        @(negedge clk);
        drive_arrival(1'b0, '0, '0);
      end
      begin
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        repeat (6) @(negedge clk);
        check_model(RegChainStatus, "first cycle after rst_n");
      end
    join
    if (model_entries.size() == 0) fail("no entry taken after rst_n");
    drain_chain("after rst_n");
  endtask

  // Random arrivals against random pops and reads
  task automatic test_chain_random();
    /*verilator no_inline_task*/
    logic [11:0] address;
    fork
      begin
        for (int n = 0; n < 600; n++) begin
          @(negedge clk);
          drive_arrival(($urandom_range(0, 4) == 0), chain_entry(300 + n, 1'($urandom_range(0, 1))),
                        random_vector());
        end
        @(negedge clk);
        drive_arrival(1'b0, '0, '0);
      end
      for (int n = 0; n < 200; n++) begin
        if ($urandom_range(0, 9) < 6) begin
          write_reg(RegFailPop, 32'h1);
        end else begin
          unique case ($urandom_range(0, 3))
            0:       address = RegFailLog0;
            1:       address = RegChainStatus;
            default: address = RegChainLog0 + 12'(4 * $urandom_range(0, 15));
          endcase
          check_model(address, "random traffic");
        end
      end
    join
    drain_chain("random traffic");
  endtask

  // ==========================================================================
  // Fail log interrupt
  // ==========================================================================

  // Offers an entry at the edge that ends the access phase of a write_reg
  // started in the same cycle
  task automatic push_fail_in_access(input fail_log_entry_t entry);
    /*verilator no_inline_task*/
    @(negedge clk);
    push_fail(entry);
  endtask

  // Reads INT_STATUS.FAIL_LOG and irq, with only FAIL_LOG enabled
  task automatic expect_fail_int(input logic expected, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    repeat (2) @(posedge clk);
    read_reg(RegIntStatus, data);
    if (data[IntFailLog] !== expected) begin
      fail($sformatf("%s: INT_STATUS 0x%08h, FAIL_LOG expected %0d", what, data, expected));
    end
    repeat (2) @(posedge clk);
    if (irq !== expected) fail($sformatf("%s: irq %0d with only FAIL_LOG enabled", what, irq));
  endtask

  // INT_STATUS.FAIL_LOG is set by an entry written, never by one dropped
  task automatic test_fail_log_int();
    /*verilator no_inline_task*/
    int unsigned met;

    for (int n = 0; n < FailLogEntries; n++) push_fail(make_entry(n));
    repeat (2) @(posedge clk);
    check_head(make_entry(0), FailLogEntries, 1'b0, "full log");
    write_reg(RegIntEnable, 32'h1 << IntFailLog);
    expect_fail_int(1'b1, "full log");
    write_reg(RegIntClear, 32'h1 << IntFailLog);
    expect_fail_int(1'b0, "after INT_CLEAR");

    // dropped on the full log
    push_fail(make_entry(16));
    repeat (2) @(posedge clk);
    check_head(make_entry(0), FailLogEntries, 1'b1, "entry dropped");
    expect_fail_int(1'b0, "entry dropped");

    // written after a pop
    write_reg(RegFailPop, 32'h1);
    check_head(make_entry(1), FailLogEntries - 1, 1'b1, "pop after the drop");
    expect_fail_int(1'b0, "pop after the drop");
    push_fail(make_entry(17));
    repeat (2) @(posedge clk);
    check_head(make_entry(1), FailLogEntries, 1'b1, "entry after a pop");
    expect_fail_int(1'b1, "entry after a pop");
    write_reg(RegIntClear, 32'h1 << IntFailLog);
    expect_fail_int(1'b0, "refilled log after INT_CLEAR");

    // written on the full log by a pop in the arrival cycle
    met = model_pop_arrivals;
    fork
      write_reg(RegFailPop, 32'h1);
      push_fail_in_access(make_entry(18));
    join
    if (model_pop_arrivals != met + 1) fail("FAIL_POP and the arrival did not meet");
    check_head(make_entry(2), FailLogEntries, 1'b1, "pop in the arrival cycle");
    expect_fail_int(1'b1, "pop in the arrival cycle");

    for (int n = 2; n < FailLogEntries; n++) begin
      check_head(make_entry(n), FailLogEntries + 2 - n, 1'b1, $sformatf("drain entry %0d", n));
      write_reg(RegFailPop, 32'h1);
    end
    check_head(make_entry(17), 2, 1'b1, "drain entry 17");
    write_reg(RegFailPop, 32'h1);
    check_head(make_entry(18), 1, 1'b1, "drain entry 18");
    write_reg(RegFailPop, 32'h1);
    expect_reg(RegFailLog0, 32'h0, "FAIL_LOG0 after draining");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string test_name;

  initial begin
    cycle = 0;
    errors = 0;
    start_pulses = 0;
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    sched_regs_state = '0;
    sched_regs_prog_end_p = 1'b0;
    sched_regs_fail_valid_p = 1'b0;
    sched_regs_fail = '0;
    sched_regs_chain = '0;
    host_regs_undeliverable_p = 1'b0;
    host_regs_link_error_p = '0;
    host_regs_power_fail_p = '0;
    sched_regs_start_refused_p = 1'b0;
    sched_regs_overrun_p = 1'b0;
    sched_regs_prog_result = PROG_NONE;
    sched_regs_prog_alarm_p = 1'b0;
    sched_regs_axi_error_p = 1'b0;
    sched_regs_axi_stray_p = 1'b0;
    host_regs_inject_done_p = 1'b0;
    sched_regs_verdict_p = 1'b0;
    sched_regs_verdict_domain = '0;
    sched_regs_verdict = verdict_e'(0);
    sched_regs_repair_pending = '0;
    sched_regs_repair_p = 1'b0;
    sched_regs_repair_domain = '0;
    sched_regs_repair_verdict = VERDICT_NONE;
    sched_regs_mem_flags_p = 1'b0;
    sched_regs_mem_flags_domain = '0;
    sched_regs_mem_flags = '0;
    sched_regs_mem_flags_clear_p = '0;
    sched_regs_power_return_p = '0;
    host_regs_group_link_error_p = 1'b0;
    sched_regs_group_status = '0;
    sched_regs_launch_skip_p = 1'b0;
    dom_repair_done = '0;
    for (int d = 0; d < NumDomains; d++) repair_req_pulses[d] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ctrl_write";
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test_name)
      "ctrl_write":    test_ctrl_write();
      "int_clear":     test_int_clear();
      "fail_overflow": test_fail_overflow();
      "counters":      test_counters();
      "power_fails":   test_power_fails();
      "clear_refused": test_clear_refused();
      "alarm_clear":   test_alarm_clear();
      "parity":        test_parity();
      "fail_log":      test_fail_log();
      "fail_log_int":  test_fail_log_int();
      "apb_rules":     test_apb_rules();
      "inject_verdict": test_inject_verdict();
      "repair_regs":   test_repair_regs();
      "repair_events": test_repair_events();
      "group_regs":    test_group_regs();
      "launch_regs":   test_launch_regs();
      "chain_log":     test_chain_log();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
