// ============================================================================
// tb_top_repair.svh
// Repair requests, review cases and resets of memory sessions
// ============================================================================

// ==========================================================================
// Constants
// ==========================================================================

localparam int unsigned RepNone    = 0;
localparam int unsigned RepBoot    = 1;
localparam int unsigned RepBootRst = 2;
localparam int unsigned RepBootPwr = 3;
localparam int unsigned RepKeep    = 4;
localparam int unsigned RepStuck   = 5;
localparam int unsigned RepFlags   = 6;
localparam int unsigned RepDisturb = 7;
localparam int unsigned RepCrc     = 8;
localparam int unsigned RepInrun   = 9;
localparam int unsigned RepBudget  = 10;
localparam int unsigned RepFail    = 11;

localparam int unsigned RepAbortPin = 1;
localparam int unsigned RepAbortSw  = 2;
localparam int unsigned RepPor      = 3;
localparam int unsigned RepRst      = 4;
localparam int unsigned RepPower    = 5;

localparam int unsigned RepTargetMemory = 1;
localparam int unsigned RepTargetRepair = 2;

localparam int unsigned RepKeepRst       = 0;
localparam int unsigned RepKeepPowerRst  = 1;
localparam int unsigned RepKeepPowerUpd  = 2;

localparam logic [11:0] RegRepairBase   = 12'h0C0;
localparam logic [11:0] RegRepairAutoEn = 12'h0C4;
localparam logic [11:0] RegRepairWeight = 12'h0C8;
localparam logic [11:0] RegRepairReq    = 12'h0CC;
localparam logic [11:0] RegRepairStatus = 12'h0D0;
localparam logic [11:0] RegMemFlags     = 12'h0D4;
localparam logic [11:0] RepRegAlarmClear = 12'h094;
localparam logic [11:0] RepRegBaseKeyOff = 12'h018;

localparam logic [31:0] RepIntRepairFail    = 32'h0000_0040;
localparam logic [31:0] RepIntPowerReturn   = 32'h0000_0080;
localparam logic [31:0] RepAlarmProgram     = 32'h0000_0001;
localparam logic [31:0] RepAlarmRepair      = 32'h0000_0004;
localparam logic [31:0] RepAlarmPowerReturn = 32'h0000_0008;
localparam logic [31:0] RepWeightReset      = 32'h0000_0010;
localparam logic [31:0] RepBudgetReset      = 32'h0000_03FF;

localparam int unsigned RepVerdictAbort = 3;
localparam int unsigned RepVerdictError = 4;
localparam int unsigned RepProgPass     = 1;
localparam int unsigned RepProgAborted  = 3;

// The memory and repair outputs take their reset values at the second edge
// after rst_n asserts, and at the fourth after dom_pwr_on falls, which
// crosses a two-flop synchronizer first
localparam int unsigned RepRstSettle = 2;
localparam int unsigned RepPowerSettle = 4;

// An abort on the pin crosses the scheduler, the ring and the endpoint
localparam int unsigned RepAbortLimit = 400;

// Edges from the abort line at the endpoint to the engine outputs seen low:
// the endpoint's register, the engine's output flop and the sampling edge
localparam int unsigned RepAbortStop = 3;

localparam int unsigned RepWaitLimit = 300000;

// ==========================================================================
// Case data
// ==========================================================================

typedef struct {
  int unsigned                slot;
  int unsigned                domain;
  int unsigned                memory;
  jlb_tb_mem_pkg::mem_fault_t fault;
} rep_fault_t;

typedef struct {
  int unsigned domain;
  int unsigned memory;
  int unsigned words;
  int unsigned width;
  int unsigned col_bits;
  int unsigned latency;
} rep_geometry_t;

int unsigned           rep_kind = RepNone;
int unsigned           rep_domain;
int unsigned           rep_option        [4];
logic        [   31:0] rep_program       [4];
logic        [   31:0] rep_table_base    = '0;
logic        [   31:0] rep_budget        = '0;
logic        [   31:0] rep_weight        = '0;
logic        [   31:0] rep_fuse_low      = '0;
logic        [   31:0] rep_fuse_high     = '0;
logic        [    3:0] rep_allow_memory  = '0;
logic        [    3:0] rep_allow_repair  = '0;
rep_geometry_t         rep_geometries    [$];
rep_fault_t            rep_faults        [$];
int unsigned           rep_chain_kind    [NumDomains];
int unsigned           rep_chain_stage   [NumDomains];
int unsigned           rep_chain_value   [NumDomains];
logic        [   63:0] rep_stuck_mask    [NumDomains] = '{default: '0};
logic        [   63:0] rep_stuck_value   [NumDomains] = '{default: '0};

// Expectations from the model. Settings and expectations start from zero,
// so that a case that leaves one out never compares against X.
int unsigned           rep_expect_events [NumDomains] [$];
logic        [   40:0] rep_expect_collar [NumDomains] [8];
bit                    rep_collar_known  [NumDomains] [8];
logic        [    7:0] rep_expect_flags  [NumDomains];
bit                    rep_flags_known   [NumDomains];
longint                rep_expect_count  [NumDomains];
bit                    rep_count_known   [NumDomains];
int unsigned           rep_expect_updates[NumDomains];
bit                    rep_updates_known [NumDomains];
logic        [   31:0] rep_status_mask   = '0;
logic        [   31:0] rep_status_value  = '0;
logic        [    3:0] rep_done_value    = '0;
logic        [   31:0] rep_int_mask      = '0;
logic        [   31:0] rep_int_value     = '0;
logic        [   31:0] rep_alarm_mask    = '0;
logic        [   31:0] rep_alarm_value   = '0;
logic        [    3:0] rep_silent        = '0;
int unsigned           rep_result;

// Settings of these cases, called for every key that read_settings does not know
function automatic bit repair_setting(input string key, input logic [63:0] field[NumFields]);
  jlb_tb_mem_pkg::mem_fault_t fault;

  case (key)
    "rep_case": begin
      rep_kind   = field[0];
      rep_domain = field[1];
      for (int k = 0; k < 4; k++) rep_option[k] = field[k+2];
    end
    "rep_program": rep_program[field[0]] = field[1][31:0];
    "rep_table": rep_table_base = field[0][31:0];
    "rep_budget": rep_budget = field[0][31:0];
    "rep_weight": rep_weight = field[0][31:0];
    "rep_fuse": begin
      rep_fuse_low  = field[0][31:0];
      rep_fuse_high = field[1][31:0];
    end
    "rep_allow": begin
      rep_allow_memory = field[0][3:0];
      rep_allow_repair = field[1][3:0];
    end
    "rep_geometry":
    rep_geometries.push_back('{field[0], field[1], field[2], field[3], field[4], field[5]});
    "rep_fault": begin
      fault.kind       = jlb_tb_mem_pkg::fault_kind_e'(field[3][1:0]);
      fault.address    = field[4][15:0];
      fault.bit_index  = field[4][21:16];
      fault.value      = field[4][24];
      fault.rising     = field[4][25];
      fault.inversion  = field[4][26];
      fault.victim     = field[5][15:0];
      fault.victim_bit = field[5][21:16];
      rep_faults.push_back('{field[0], field[1], field[2], fault});
    end
    "rep_chain": begin
      rep_chain_kind[field[0]]  = field[1];
      rep_chain_stage[field[0]] = field[2];
      rep_chain_value[field[0]] = field[3];
    end
    "rep_stuck": begin
      rep_stuck_mask[field[0]]  = field[1];
      rep_stuck_value[field[0]] = field[2];
    end
    "rep_event": rep_expect_events[field[0]].push_back(field[1]);
    "rep_collar": begin
      rep_expect_collar[field[0]][field[1]] = field[2][40:0];
      rep_collar_known[field[0]][field[1]]  = 1'b1;
    end
    "rep_flags": begin
      rep_expect_flags[field[0]] = field[1][7:0];
      rep_flags_known[field[0]]  = 1'b1;
    end
    "rep_count": begin
      rep_expect_count[field[0]] = field[1];
      rep_count_known[field[0]]  = 1'b1;
    end
    "rep_updates": begin
      rep_expect_updates[field[0]] = field[1];
      rep_updates_known[field[0]]  = 1'b1;
    end
    "rep_status": begin
      rep_status_mask  = field[0][31:0];
      rep_status_value = field[1][31:0];
    end
    "rep_done": rep_done_value = field[0][3:0];
    "rep_int": begin
      rep_int_mask  = field[0][31:0];
      rep_int_value = field[1][31:0];
    end
    "rep_alarm": begin
      rep_alarm_mask  = field[0][31:0];
      rep_alarm_value = field[1][31:0];
    end
    "rep_silent": rep_silent = field[0][3:0];
    "rep_result": rep_result = field[0];
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ==========================================================================
// Models of each domain
// ==========================================================================

`define REP_MEMORY(d) u_device.gen_domain[d].u_memory

task automatic rep_model_setup();
  /*verilator no_inline_task*/
  if (rep_fuse_high != 0) u_device.u_mem.set_fuse_shadow(rep_fuse_low, rep_fuse_high);
  for (int d = 0; d < NumDomains; d++) begin
    case (d)
      0: begin
        `REP_MEMORY(0).check_enable   = 1'b1;
        `REP_MEMORY(0).memory_allowed = rep_allow_memory[0];
        `REP_MEMORY(0).repair_allowed = rep_allow_repair[0];
      end
      1: begin
        `REP_MEMORY(1).check_enable   = 1'b1;
        `REP_MEMORY(1).memory_allowed = rep_allow_memory[1];
        `REP_MEMORY(1).repair_allowed = rep_allow_repair[1];
      end
      2: begin
        `REP_MEMORY(2).check_enable   = 1'b1;
        `REP_MEMORY(2).memory_allowed = rep_allow_memory[2];
        `REP_MEMORY(2).repair_allowed = rep_allow_repair[2];
      end
      default: begin
        `REP_MEMORY(3).check_enable   = 1'b1;
        `REP_MEMORY(3).memory_allowed = rep_allow_memory[3];
        `REP_MEMORY(3).repair_allowed = rep_allow_repair[3];
      end
    endcase
    rep_set_stuck(d, rep_stuck_mask[d], rep_stuck_value[d]);
  end
  foreach (rep_geometries[k]) begin
    rep_geometry_t g;

    g = rep_geometries[k];
    case (g.domain)
      0: `REP_MEMORY(0).set_geometry(g.memory, g.words, g.width, g.col_bits, g.latency);
      1: `REP_MEMORY(1).set_geometry(g.memory, g.words, g.width, g.col_bits, g.latency);
      2: `REP_MEMORY(2).set_geometry(g.memory, g.words, g.width, g.col_bits, g.latency);
      default: `REP_MEMORY(3).set_geometry(g.memory, g.words, g.width, g.col_bits, g.latency);
    endcase
  end
  for (int d = 0; d < NumDomains; d++)
    rep_set_chain(d, rep_chain_kind[d], rep_chain_stage[d], rep_chain_value[d]);
  rep_apply_faults(0);
endtask

// Faults of one slot replace those of the previous slot on every domain
task automatic rep_apply_faults(input int unsigned slot);
  /*verilator no_inline_task*/
  `REP_MEMORY(0).clear_faults();
  `REP_MEMORY(1).clear_faults();
  `REP_MEMORY(2).clear_faults();
  `REP_MEMORY(3).clear_faults();
  foreach (rep_faults[k]) begin
    if (rep_faults[k].slot != slot) continue;
    case (rep_faults[k].domain)
      0: `REP_MEMORY(0).add_fault(rep_faults[k].memory, rep_faults[k].fault);
      1: `REP_MEMORY(1).add_fault(rep_faults[k].memory, rep_faults[k].fault);
      2: `REP_MEMORY(2).add_fault(rep_faults[k].memory, rep_faults[k].fault);
      default: `REP_MEMORY(3).add_fault(rep_faults[k].memory, rep_faults[k].fault);
    endcase
  end
endtask

task automatic rep_set_chain(input int unsigned d, input int unsigned kind,
                             input int unsigned stage, input int unsigned value);
  /*verilator no_inline_task*/
  case (d)
    0: begin
      `REP_MEMORY(0).clear_chain();
      if (kind != 0)
        `REP_MEMORY(0).set_chain_fault(jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
    end
    1: begin
      `REP_MEMORY(1).clear_chain();
      if (kind != 0)
        `REP_MEMORY(1).set_chain_fault(jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
    end
    2: begin
      `REP_MEMORY(2).clear_chain();
      if (kind != 0)
        `REP_MEMORY(2).set_chain_fault(jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
    end
    default: begin
      `REP_MEMORY(3).clear_chain();
      if (kind != 0)
        `REP_MEMORY(3).set_chain_fault(jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
    end
  endcase
endtask

task automatic rep_set_stuck(input int unsigned d, input logic [63:0] mask,
                             input logic [63:0] value);
  /*verilator no_inline_task*/
  case (d)
    0: begin
      `REP_MEMORY(0).rdata_stuck_mask  = mask;
      `REP_MEMORY(0).rdata_stuck_value = value;
    end
    1: begin
      `REP_MEMORY(1).rdata_stuck_mask  = mask;
      `REP_MEMORY(1).rdata_stuck_value = value;
    end
    2: begin
      `REP_MEMORY(2).rdata_stuck_mask  = mask;
      `REP_MEMORY(2).rdata_stuck_value = value;
    end
    default: begin
      `REP_MEMORY(3).rdata_stuck_mask  = mask;
      `REP_MEMORY(3).rdata_stuck_value = value;
    end
  endcase
endtask

task automatic rep_collar_checks(input bit enable);
  /*verilator no_inline_task*/
  `REP_MEMORY(0).check_enable = enable;
  `REP_MEMORY(1).check_enable = enable;
  `REP_MEMORY(2).check_enable = enable;
  `REP_MEMORY(3).check_enable = enable;
endtask

function automatic logic [40:0] rep_collar(input int unsigned d, input int unsigned m);
  case (d)
    0: return `REP_MEMORY(0).repair_loaded[m];
    1: return `REP_MEMORY(1).repair_loaded[m];
    2: return `REP_MEMORY(2).repair_loaded[m];
    default: return `REP_MEMORY(3).repair_loaded[m];
  endcase
endfunction

function automatic int unsigned rep_updates(input int unsigned d);
  case (d)
    0: return `REP_MEMORY(0).update_pulses;
    1: return `REP_MEMORY(1).update_pulses;
    2: return `REP_MEMORY(2).update_pulses;
    default: return `REP_MEMORY(3).update_pulses;
  endcase
endfunction

function automatic int unsigned rep_collar_errors(input int unsigned d);
  case (d)
    0: return `REP_MEMORY(0).errors;
    1: return `REP_MEMORY(1).errors;
    2: return `REP_MEMORY(2).errors;
    default: return `REP_MEMORY(3).errors;
  endcase
endfunction

`undef REP_MEMORY

// ==========================================================================
// Ring probe: request packets from the host, with their CRC
// ==========================================================================

int unsigned rep_writes      [NumDomains] [int unsigned];
int unsigned rep_bad_writes  [NumDomains] [int unsigned];
longint      rep_write_cycle [NumDomains] [int unsigned];
longint      rep_bad_cycle   [NumDomains] [int unsigned];
int unsigned rep_start_kinds [NumDomains] [$];
longint      rep_start_cycles[NumDomains] [$];
int unsigned rep_packets     [NumDomains];
int unsigned rep_bad_total   [NumDomains];

always @(posedge clk) begin
  pkt_hdr_t    header;
  logic [15:0] crc;
  logic [31:0] first;
  int unsigned words;
  bit          open;
  ring_flit_t  flit;
  int unsigned d;

  flit = link_flit[0];
  if (!por_n) begin
    open = 1'b0;
  end else if (flit.valid) begin
    if (flit.sop) begin
      header = pkt_hdr_t'(flit.data);
      crc    = crc16_step(CrcInit, flit.data, 32);
      words  = 0;
      open   = 1'b1;
    end else if (open && flit.eop) begin
      crc  = crc16_step(crc, flit.data, 16);
      open = 1'b0;
      d    = header.dst;
      if (d < NumDomains && header.op != OP_SYNC) rep_packets[d]++;
      if (d < NumDomains && header.op == OP_WRITE) begin
        if (crc == flit.data[15:0]) begin
          if (!rep_writes[d].exists(header.addr)) rep_writes[d][header.addr] = 0;
          rep_writes[d][header.addr]++;
          rep_write_cycle[d][header.addr] = cycle;
          if (header.addr == EpCtrl && first[0]) begin
            rep_start_kinds[d].push_back(first[2:1]);
            rep_start_cycles[d].push_back(cycle);
          end
        end else begin
          if (!rep_bad_writes[d].exists(header.addr)) rep_bad_writes[d][header.addr] = 0;
          rep_bad_writes[d][header.addr]++;
          rep_bad_total[d]++;
          rep_bad_cycle[d][header.addr] = cycle;
        end
      end
    end else if (open) begin
      crc = crc16_step(crc, flit.data, 32);
      if (words == 0) first = flit.data;
      words++;
    end
  end
end

function automatic int unsigned rep_write_count(input int unsigned d, input logic [10:0] address,
                                                input bit bad);
  if (bad) return rep_bad_writes[d].exists(address) ? rep_bad_writes[d][address] : 0;
  return rep_writes[d].exists(address) ? rep_writes[d][address] : 0;
endfunction

// ==========================================================================
// Port checks
// ==========================================================================

int unsigned           rep_reset_kind;
logic        [NumDomains-1:0] rep_done_at_assert;
logic        [NumDomains-1:0] rep_iso_q;
int unsigned           rep_reset_edges;
int unsigned           rep_port_errors;
longint                rep_iso_rise      [NumDomains];
longint                rep_iso_fall      [NumDomains];
longint                rep_test_en_rise  [NumDomains];
longint                rep_shift_rise    [NumDomains];
int unsigned           rep_concurrent_peak;
bit                    rep_concurrent_check;
int unsigned           rep_apb_before_done;
bit                    rep_watch_software;

task automatic rep_port_fail(input string reason);
  /*verilator no_inline_task*/
  rep_port_errors++;
  if (rep_port_errors <= 5) fail(reason);
endtask

function automatic bit rep_outputs_quiet(input int unsigned d);
  return !u_device.dom_mem_test_en[d] && !u_device.dom_mem_we[d] && !u_device.dom_mem_re[d] &&
      u_device.dom_mem_sel[d] == '0 && u_device.dom_mem_addr[d] == '0 &&
      u_device.dom_mem_wdata[d] == '0 && !u_device.dom_rep_shift[d] &&
      !u_device.dom_rep_update[d] && !u_device.dom_rep_si[d];
endfunction

always @(posedge clk) begin
  int unsigned isolated;

  rep_iso_q <= u_device.dom_iso_req;
  if (rep_kind != RepNone) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (u_device.dom_iso_req[d] && !rep_iso_q[d]) rep_iso_rise[d] = cycle;
      if (!u_device.dom_iso_req[d] && rep_iso_q[d]) rep_iso_fall[d] = cycle;
      if (u_device.dom_mem_test_en[d] && rep_test_en_rise[d] < rep_iso_rise[d])
        rep_test_en_rise[d] = cycle;
      if (u_device.dom_rep_shift[d] && rep_shift_rise[d] < rep_iso_rise[d])
        rep_shift_rise[d] = cycle;
      if (por_n && u_device.dom_mem_test_en[d] && !u_device.dom_iso_req[d])
        rep_port_fail($sformatf("domain %0d: dom_mem_test_en high while not isolated", d));
    end
    if (rep_watch_software && u_device.apb_psel) rep_apb_before_done++;
    if (rep_concurrent_check) begin
      isolated = $countones(u_device.dom_iso_req);
      if (isolated > rep_concurrent_peak) rep_concurrent_peak = isolated;
    end
  end

  // Outputs at their reset values while a reset is asserted
  if (rep_reset_kind != 0) begin
    rep_reset_edges++;
    for (int d = 0; d < NumDomains; d++) begin
      if (rep_reset_kind == RepPower && d != rep_domain) continue;
      if (rep_reset_kind == RepPower && rep_reset_edges <= RepPowerSettle) continue;
      if (!(rep_reset_kind == RepRst && rep_reset_edges <= RepRstSettle) && !rep_outputs_quiet(d))
        rep_port_fail($sformatf("domain %0d: memory or repair outputs not at reset values in %s",
                                d, rep_reset_name(rep_reset_kind)));
      case (rep_reset_kind)
        RepPor:
        if (u_device.dom_repair_done[d])
          rep_port_fail($sformatf("por_n: dom_repair_done[%0d] high", d));
        RepRst:
        if (u_device.dom_repair_done[d] != rep_done_at_assert[d])
          rep_port_fail($sformatf("rst_n: dom_repair_done[%0d] changed", d));
        default:
        if (u_device.dom_repair_done[d])
          rep_port_fail($sformatf("power-down: dom_repair_done[%0d] high", d));
      endcase
    end
  end
end

// Abort line of each endpoint, at its port
function automatic bit rep_ep_abort(input int unsigned d);
  case (d)
    0: return u_device.u_dut.g_domain[0].u_domain.u_ep.sched_ep_abort;
    1: return u_device.u_dut.g_domain[1].u_domain.u_ep.sched_ep_abort;
    2: return u_device.u_dut.g_domain[2].u_domain.u_ep.sched_ep_abort;
    default: return u_device.u_dut.g_domain[3].u_domain.u_ep.sched_ep_abort;
  endcase
endfunction

function automatic string rep_reset_name(input int unsigned kind);
  case (kind)
    RepAbortPin: return "abort_req";
    RepAbortSw: return "CTRL.SW_ABORT";
    RepPor: return "por_n";
    RepRst: return "rst_n";
    default: return "power-down";
  endcase
endfunction

// ==========================================================================
// Steps
// ==========================================================================

task automatic rep_read(input logic [11:0] address, output logic [31:0] data);
  /*verilator no_inline_task*/
  u_device.u_apb.read(address, data);
endtask

task automatic rep_write(input logic [11:0] address, input logic [31:0] data);
  /*verilator no_inline_task*/
  u_device.u_apb.write(address, data);
endtask

task automatic rep_expect_reg(input logic [11:0] address, input logic [31:0] mask,
                              input logic [31:0] value, input string step);
  /*verilator no_inline_task*/
  logic [31:0] data;

  rep_read(address, data);
  if ((data & mask) != (value & mask))
    fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under 0x%08h", step,
                   address, data, value & mask, mask));
endtask

// REPAIR_STATUS fields of one domain
function automatic logic [31:0] rep_status_field(input int unsigned d, input bit done,
                                                 input bit pending, input int unsigned verdict);
  return (32'(done) << d) | (32'(pending) << (4 + d)) | (32'(verdict) << (8 + 3 * d));
endfunction

function automatic logic [31:0] rep_domain_mask(input int unsigned d);
  return rep_status_field(d, 1'b1, 1'b1, 7);
endfunction

task automatic rep_registers();
  /*verilator no_inline_task*/
  if (rep_table_base != 0) rep_write(RegRepairBase, rep_table_base);
  if (rep_budget != 0) rep_write(RegBudget, rep_budget);
  if (rep_weight != 0) rep_write(RegRepairWeight, rep_weight);
  rep_write(RegIntEnable, IntProgEnd | RepIntRepairFail | RepIntPowerReturn);
endtask

// Program end cleared, reports kept for the checks at the end
task automatic rep_clear_program();
  /*verilator no_inline_task*/
  rep_write(RepRegAlarmClear, RepAlarmProgram);
  rep_write(RegIntClear, IntProgEnd);
endtask

task automatic rep_sw_program(input logic [31:0] base);
  /*verilator no_inline_task*/
  rep_write(RegBaseSw, base);
  rep_write(RegTrigEn, TrigEnSw);
  rep_write(RegCtrl, CtrlSwStart);
endtask

task automatic rep_wait_events(input int unsigned d, input int unsigned count,
                               input string step);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while (u_device.u_fc.count(d) < count && cycle - start < RepWaitLimit) @(posedge clk);
  if (u_device.u_fc.count(d) < count)
    fail($sformatf("%s: domain %0d has %0d reports, waited for %0d", step, d,
                   u_device.u_fc.count(d), count));
endtask

task automatic rep_wait_done(input logic [3:0] mask, input logic [3:0] value, input string step);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while ((u_device.dom_repair_done & mask) != value && cycle - start < RepWaitLimit)
    @(posedge clk);
  if ((u_device.dom_repair_done & mask) != value)
    fail($sformatf("%s: dom_repair_done %04b, waited for %04b under %04b", step,
                   u_device.dom_repair_done, value, mask));
endtask

task automatic rep_wait_shift(input int unsigned d, input int unsigned cycles, input string step);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while (!u_device.dom_rep_shift[d] && cycle - start < RepWaitLimit) @(posedge clk);
  repeat (cycles) @(posedge clk);
  if (!u_device.dom_rep_shift[d]) fail($sformatf("%s: repair chain of domain %0d not shifting",
                                                 step, d));
endtask

task automatic rep_wait_test_en(input int unsigned d, input int unsigned cycles,
                                input string step);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while (!u_device.dom_mem_test_en[d] && cycle - start < RepWaitLimit) @(posedge clk);
  repeat (cycles) @(posedge clk);
  if (!u_device.dom_mem_test_en[d]) fail($sformatf("%s: memory test of domain %0d not running",
                                                   step, d));
endtask

task automatic rep_wait_released(input int unsigned d, input string step);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while (u_device.dom_iso_req[d] && cycle - start < RepWaitLimit) @(posedge clk);
  if (u_device.dom_iso_req[d]) fail($sformatf("%s: domain %0d still isolated", step, d));
endtask

task automatic rep_power_cycle(input int unsigned d, input int unsigned cycles);
  /*verilator no_inline_task*/
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b1;
  $display("repair: domain %0d power cycled for %0d cycles, back at cycle %0d", d, cycles, cycle);
endtask

task automatic rep_wait_ended(input int unsigned d);
  /*verilator no_inline_task*/
  ring_flit_t   flit;
  pkt_hdr_t     header;
  status_word_t word;
  bit           status_packet;
  int unsigned  index;
  longint       start;

  start = cycle;
  status_packet = 1'b0;
  index = 0;
  while (cycle - start < RepWaitLimit) begin
    @(posedge clk);
    flit = u_device.u_dut.u_host.ring_host_flit;
    if (!flit.valid) continue;
    if (flit.sop) begin
      header = pkt_hdr_t'(flit.data);
      status_packet = header.op == OP_STATUS && header.src == d;
      index = 0;
    end else begin
      index++;
      word = status_word_t'(flit.data);
      if (status_packet && index == 1 && word.state == SESS_ENDED && word.tag != '0) begin
        $display("repair: ENDED of domain %0d with verdict %0d at cycle %0d", d, word.verdict,
                 cycle);
        return;
      end
    end
  end
  fail($sformatf("no ENDED status of domain %0d on the return link", d));
endtask

// ==========================================================================
// Resets and aborts
// ==========================================================================

// The abort or reset, then an APB read of REPAIR_STATUS in the first cycle
// after it ends. The read data is returned for the case to judge.
task automatic rep_disturb(input int unsigned kind, input int unsigned d, input int unsigned hold,
                           output logic [31:0] first_status, output logic [31:0] during_status);
  /*verilator no_inline_task*/
  int unsigned updates;
  longint      start;

  updates = rep_updates(d);
  during_status = '0;
  $display("repair: %s at cycle %0d, domain %0d", rep_reset_name(kind), cycle, d);
  case (kind)
    RepAbortPin, RepAbortSw: begin
      if (kind == RepAbortPin) begin
        @(negedge clk);
        u_device.abort_req = 1'b1;
      end else begin
        rep_write(RegCtrl, CtrlSwAbort);
      end
      // Measured from the abort line at the endpoint's port, which the
      // endpoint registers once before it stops the engine or the chain
      start = cycle;
      while (!rep_ep_abort(d) && cycle - start < RepAbortLimit) @(posedge clk);
      if (!rep_ep_abort(d)) fail($sformatf("%s: no abort at endpoint %0d", rep_reset_name(kind), d));
      start = cycle;
      while ((u_device.dom_mem_test_en[d] || u_device.dom_rep_shift[d]) &&
             cycle - start < RepAbortLimit)
        @(posedge clk);
      $display("MEASURE abort_to_stop=%0d", cycle - start);
      if (cycle - start > RepAbortStop)
        fail($sformatf("%s: engine outputs of domain %0d fell %0d cycles after the abort line",
                       rep_reset_name(kind), d, cycle - start));
      @(posedge clk);
      if (!rep_outputs_quiet(d))
        fail($sformatf("%s: outputs of domain %0d not at their reset values after the abort",
                       rep_reset_name(kind), d));
      if (kind == RepAbortPin) begin
        repeat (hold) @(posedge clk);
        rep_read(RegRepairStatus, during_status);
        @(negedge clk);
        u_device.abort_req = 1'b0;
      end
    end
    RepPor, RepRst: begin
      rep_done_at_assert = u_device.dom_repair_done;
      @(negedge clk);
      rep_reset_edges = 0;
      rep_reset_kind = kind;
      if (kind == RepPor) por_n = 1'b0;
      else rst_n = 1'b0;
      repeat (hold) @(posedge clk);
      @(negedge clk);
      por_n = 1'b1;
      rst_n = 1'b1;
      rep_reset_kind = 0;
    end
    default: begin
      @(negedge clk);
      rep_reset_edges = 0;
      rep_reset_kind = RepPower;
      u_device.dom_pwr_on[d] = 1'b0;

      // The collars check their bus against their own power, so their checks
      // are held off until the cluster reset has taken the outputs down
      rep_collar_checks(1'b0);
      repeat (RepPowerSettle + 1) @(posedge clk);
      rep_collar_checks(1'b1);
      repeat (hold - RepPowerSettle - 1) @(posedge clk);
      @(negedge clk);
      u_device.dom_pwr_on[d] = 1'b1;
      rep_reset_kind = 0;
    end
  endcase
  rep_read(RegRepairStatus, first_status);
  $display("repair: REPAIR_STATUS 0x%08h in the first access after the %s", first_status,
           rep_reset_name(kind));
  if (rep_updates(d) != updates)
    fail($sformatf("%s: repair update given on domain %0d", rep_reset_name(kind), d));
endtask

// ==========================================================================
// Cases
// ==========================================================================

// Boot repair from the parameters, with the fuse shadow valid after a delay
task automatic rep_boot();
  /*verilator no_inline_task*/
  int unsigned delay;

  delay = rep_option[0];
  rep_watch_software = rep_option[1] != 0;
  for (int k = 0; k < delay; k++) begin
    @(posedge clk);
    if (u_device.dom_iso_req != '0) begin
      fail("repair admitted while fuse_shadow_valid is low");
      break;
    end
  end
  if (delay != 0) begin
    if (u_device.u_mem.fuse_beats != 0)
      fail($sformatf("%0d fuse shadow beats read before it was valid", u_device.u_mem.fuse_beats));
    rep_expect_reg(RegRepairStatus, 32'hFF, 32'hF0, "fuse shadow invalid");
  end
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  for (int d = 0; d < NumDomains; d++) rep_wait_events(d, rep_expect_events[d].size(), "boot");
  rep_wait_done('1, rep_done_value, "boot");
  rep_watch_software = 1'b0;
  if (rep_option[1] != 0 && rep_apb_before_done != 0)
    fail($sformatf("%0d APB cycles before the boot repairs ended", rep_apb_before_done));
endtask

// rst_n while every domain shifts its boot repair
task automatic rep_boot_rst();
  /*verilator no_inline_task*/
  logic [31:0] first;
  logic [31:0] during;
  int unsigned d;

  d = rep_domain;
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  rep_wait_shift(d, rep_option[0], "boot rst_n");
  rep_disturb(RepRst, d, rep_option[1], first, during);
  if (first[3:0] != rep_done_at_assert)
    fail($sformatf("REPAIR_STATUS 0x%08h after rst_n, DONE was %04b before it", first,
                   rep_done_at_assert));

  // The controller leaves reset through its synchronizer, so the raised
  // requests are read a few cycles after the first access
  repeat (8) @(posedge clk);
  rep_read(RegRepairStatus, first);
  if (first[7:4] != (~rep_done_at_assert & ~first[3:0]))
    fail($sformatf("REPAIR_STATUS 0x%08h after rst_n, requests not raised again for %04b",
                   first, ~rep_done_at_assert));
  if (rep_done_at_assert[d]) fail("boot rst_n: the cut domain was already repaired");

  // A domain whose update came before rst_n but whose report did not is
  // repaired and never reported, because the reset cut its session short.
  for (int k = 0; k < NumDomains; k++) begin
    if (rep_done_at_assert[k] && u_device.u_fc.count(k) == 0) begin
      $display("repair: domain %0d loaded before rst_n, its report cut", k);
      rep_expect_events[k].delete();
    end
  end
  for (int k = 0; k < NumDomains; k++) rep_wait_events(k, rep_expect_events[k].size(), "boot");
  rep_wait_done('1, rep_done_value, "after rst_n");
endtask

// Power cycle of one domain while a key-off program runs. The fuse shadow
// is invalid meanwhile, so the repair request stays pending while the
// domain's MEMORY descriptor comes to the head.
task automatic rep_boot_power();
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned d;
  int unsigned other;
  int unsigned middle;

  d = rep_domain;
  other = rep_option[0];
  middle = rep_option[2];
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  rep_wait_done('1, '1, "boot");
  for (int k = 0; k < NumDomains; k++) rep_wait_events(k, 1, "boot");

  rep_registers();
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b0;
  rep_write(RepRegBaseKeyOff, rep_program[0]);
  rep_write(RegTrigEn, TrigEnKeyOff);
  pulse_key_off();
  rep_wait_test_en(other, 64, "key-off program");
  rep_power_cycle(d, rep_option[1]);
  repeat (RepPowerSettle) @(posedge clk);
  if (u_device.dom_repair_done[d]) fail("dom_repair_done still high after the power cycle");

  // The MEMORY descriptor of the domain waits at the head
  rep_wait_test_en(middle, 0, "key-off program");
  for (int k = 0; k < rep_option[3]; k++) begin
    @(posedge clk);
    if (u_device.dom_iso_req[d]) begin
      fail($sformatf("domain %0d isolated with its repair pending and the fuse shadow invalid",
                     d));
      break;
    end
  end
  rep_read(RegRepairStatus, data);
  if (data[d] || !data[4+d])
    fail($sformatf("REPAIR_STATUS 0x%08h while the repair waits, expected PENDING without DONE",
                   data));
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;

  wait_program_end(watchdog_cycles);
  rep_wait_done('1, rep_done_value, "after the program");
  expect_program_result(RepProgPass, "key-off program");

  // The repair of the returned domain goes ahead of its MEMORY session
  if (rep_start_kinds[d].size() != 3 || rep_start_kinds[d][1] != KIND_REPAIR ||
      rep_start_kinds[d][2] != KIND_MEMORY)
    fail($sformatf("domain %0d: START kinds %p, expected REPAIR, REPAIR, MEMORY", d,
                   rep_start_kinds[d]));
endtask

// Repair done across rst_n and power drops
task automatic rep_keep();
  /*verilator no_inline_task*/
  logic [31:0] first;
  logic [31:0] during;
  int unsigned d;

  d = rep_domain;
  rep_registers();
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  rep_write(RegRepairReq, 32'(1) << d);
  case (rep_option[0])
    RepKeepRst: begin
      rep_wait_events(d, 1, "repair");
      rep_wait_done(4'(1) << d, 4'(1) << d, "repair");
      rep_wait_released(d, "repair");
      rep_disturb(RepRst, d, rep_option[1], first, during);
      if (!first[d] || first[4+d])
        fail($sformatf("REPAIR_STATUS 0x%08h after rst_n, DONE and not PENDING expected", first));
    end
    RepKeepPowerRst: begin
      rep_wait_events(d, 1, "repair");
      rep_wait_done(4'(1) << d, 4'(1) << d, "repair");
      rep_wait_released(d, "repair");
      rep_done_at_assert = u_device.dom_repair_done;
      @(negedge clk);
      rep_reset_edges = 0;
      rep_reset_kind = RepRst;
      rst_n = 1'b0;
      repeat (4) @(posedge clk);
      rep_reset_kind = 0;
      rep_power_cycle(d, rep_option[1]);
      repeat (4) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      rep_read(RegRepairStatus, first);
      if (first[d] || u_device.dom_repair_done[d])
        fail($sformatf("REPAIR_STATUS 0x%08h, port %04b after a power drop during rst_n", first,
                       u_device.dom_repair_done));
    end
    default: begin
      // The power falls at each offset from the last shift cycle and then
      // inside the cycle of the update strobe, so that the synchronized flag
      // meets the strobe in one of the rounds
      for (int round = 0; round <= rep_option[2]; round++) begin
        longint start;

        if (round != 0) rep_write(RegRepairReq, 32'(1) << d);
        start = cycle;
        if (round < rep_option[2]) begin
          while (!u_device.dom_rep_shift[d] && cycle - start < RepWaitLimit) @(posedge clk);
          while (u_device.dom_rep_shift[d] && cycle - start < RepWaitLimit) @(posedge clk);
          repeat (round) @(posedge clk);
          @(negedge clk);
        end else begin
          do @(negedge clk); while (!u_device.dom_rep_update[d] && cycle - start < RepWaitLimit);
          if (!u_device.dom_rep_update[d]) fail("no repair update strobe");
        end
        u_device.dom_pwr_on[d] = 1'b0;
        repeat (rep_option[1]) @(posedge clk);
        @(negedge clk);
        u_device.dom_pwr_on[d] = 1'b1;
        rep_read(RegRepairStatus, first);
        if (first[d] || u_device.dom_repair_done[d])
          fail($sformatf("REPAIR_STATUS 0x%08h, port %04b after a power drop in round %0d", first,
                         u_device.dom_repair_done, round));
        rep_wait_events(d, round + 1, "repair cut at the update");
        rep_wait_released(d, "repair cut at the update");
      end
    end
  endcase
  repeat (20) @(posedge clk);
  if (u_device.dom_repair_done[d] != (rep_option[0] == RepKeepRst))
    fail($sformatf("dom_repair_done[%0d] %0b after the reset", d, u_device.dom_repair_done[d]));

  // The next repair is served as usual
  rep_registers();
  rep_write(RegRepairReq, 32'(1) << d);
  rep_wait_events(d, rep_expect_events[d].size(), "second repair");
  rep_wait_done(4'(1) << d, 4'(1) << d, "second repair");
endtask

// Stuck read data bit: fail count read from the endpoint after the program
task automatic rep_stuck();
  /*verilator no_inline_task*/
  logic [ 7:0] status;
  logic [50:0] result;
  int unsigned d;

  d = rep_domain;
  rep_registers();
  rep_sw_program(rep_program[0]);
  wait_program_end(watchdog_cycles);
  auth_start();
  unlock_attempt(1'b1, 1'b1, status);
  ring_access(1'b0, d, EpMemResult, '0, result);
  $display("MEASURE mem_result=0x%08h fail_reads=%0d", result[31:0], result[31:8]);
  if (result[49:32] != 0) fail($sformatf("EP_MEM_RESULT read gives 0x%013h", result));
  if (rep_count_known[d] && (result[31:8] != rep_expect_count[d][23:0] ||
                             result[7:0] != rep_expect_flags[d]))
    fail($sformatf("EP_MEM_RESULT 0x%08h, model count %0d flags 0x%02h", result[31:0],
                   rep_expect_count[d], rep_expect_flags[d]));
endtask

// Power-down right after the ENDED of a failing memory session
task automatic rep_flags();
  /*verilator no_inline_task*/
  int unsigned d;

  d = rep_domain;
  rep_registers();
  rep_sw_program(rep_program[0]);
  wait_program_end(watchdog_cycles);
  rep_clear_program();
  rep_expect_reg(RegMemFlags, 32'hFF << (8 * d), 32'(rep_option[0]) << (8 * d), "first session");

  // A STATUS sent for the WRITEs ahead of the START still shows the first
  // session ENDED, so the wait starts at the end of the engine run
  rep_apply_faults(1);
  rep_sw_program(rep_program[0]);
  rep_wait_test_en(d, 0, "second session");
  while (u_device.dom_mem_test_en[d]) @(posedge clk);
  rep_wait_ended(d);
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b0;
  repeat (rep_option[1]) @(posedge clk);
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b1;
  wait_program_end(watchdog_cycles);
endtask

// Abort or reset in mid-memory test or mid-repair
task automatic rep_disturb_case();
  /*verilator no_inline_task*/
  logic [31:0] first;
  logic [31:0] during;
  int unsigned d;
  int unsigned other;
  int unsigned kind;
  bit          repair;
  bit          cleared;

  d       = rep_domain;
  other   = (d + 1) % NumDomains;
  repair  = rep_option[0] == RepTargetRepair;
  kind    = rep_option[1];
  cleared = kind == RepPor || kind == RepRst;
  rep_registers();
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  rep_sw_program(rep_program[0]);
  if (repair) begin
    rep_wait_test_en(other, 16, "program");
    rep_write(RegRepairReq, 32'(1) << d);
    rep_wait_shift(d, rep_option[2], "repair");
  end else begin
    rep_wait_test_en(d, rep_option[2], "memory session");
  end
  if (cleared) u_device.u_fc.clear();
  rep_disturb(kind, d, rep_option[3], first, during);

  // First access after the end of the reset or abort
  case (kind)
    RepAbortPin, RepAbortSw: begin
      if (repair && kind == RepAbortPin && during[4+d] != 1'b1)
        fail($sformatf("REPAIR_STATUS 0x%08h under abort_req, request not kept", during));
      if (first[d]) fail($sformatf("REPAIR_STATUS 0x%08h after the abort, DONE set", first));
      if (repair && !first[4+d])
        fail($sformatf("REPAIR_STATUS 0x%08h after the abort, request not kept", first));
    end
    RepPor:
    if (first != 0) fail($sformatf("REPAIR_STATUS 0x%08h after por_n, expected 0", first));
    RepRst:
    if (first != 0) fail($sformatf("REPAIR_STATUS 0x%08h after rst_n, expected 0", first));
    default:
    if (first[d]) fail($sformatf("REPAIR_STATUS 0x%08h after the power-down, DONE set", first));
  endcase
  if (cleared) begin
    repeat (10) @(posedge clk);
    if (u_device.u_fc.events.size() != 0)
      fail($sformatf("%0d reports of sessions cut by %s", u_device.u_fc.events.size(),
                     rep_reset_name(kind)));
  end

  // Program and repair once more
  if (kind == RepAbortPin || kind == RepAbortSw) begin
    wait_program_end(watchdog_cycles);
    expect_program_result(RepProgAborted, "aborted program");
    rep_clear_program();
  end else if (kind == RepPower) begin
    if (!repair) begin
      wait_program_end(watchdog_cycles);
      rep_clear_program();
    end
  end else begin
    rep_wait_released(d, "after the reset");
  end
  if (repair) begin
    if (kind == RepPower) wait_program_end(watchdog_cycles);
    if (kind != RepAbortPin && kind != RepAbortSw) begin
      rep_registers();
      rep_write(RegRepairReq, 32'(1) << d);
    end
    rep_wait_events(d, rep_expect_events[d].size(), "repair after");
    rep_wait_done(4'(1) << d, 4'(1) << d, "repair after");
  end else begin
    rep_registers();
    rep_sw_program(rep_program[0]);
    wait_program_end(watchdog_cycles);
    expect_program_result(RepProgPass, "program after");
  end
endtask

// CRC error injected into the setup block or image WRITE
int unsigned rep_inject_arms;

task automatic rep_arm_inject(input int unsigned d);
  /*verilator no_inline_task*/
  rep_write(RegInject, 32'h1 | (32'(OpWrite) << 4) | (32'(d) << 8));
  rep_inject_arms++;
  $display("repair: INJECT armed at cycle %0d", cycle);
endtask

task automatic rep_crc();
  /*verilator no_inline_task*/
  longint      start;
  longint      engine;
  longint      last_start;
  int unsigned d;
  logic [10:0] address;

  d = rep_domain;
  address = rep_option[0] == RepTargetRepair ? EpRepairImageBase : EpMemSetupBase;
  rep_registers();
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;

  // First armed once the one-word EP_CFG2 WRITE ahead of the block has left.
  // The host corrupts the next packet it selects after the arming, which can
  // be a WRITE behind the block. The block is then hit on its resend, so the
  // control is armed again after each corrupted packet, three times at most.
  fork
    begin
      ring_flit_t  flit;
      pkt_hdr_t    header;
      bit          in_cfg2;
      int unsigned bad_before;

      in_cfg2 = 1'b0;
      start = cycle;
      while (rep_inject_arms == 0 && cycle - start < RepWaitLimit) begin
        @(posedge clk);
        flit = link_flit[0];
        header = pkt_hdr_t'(flit.data);
        if (flit.valid && flit.sop)
          in_cfg2 = header.op == OP_WRITE && header.dst == d && header.addr == EpCfg2;
        else if (flit.valid && flit.eop && in_cfg2) rep_arm_inject(d);
      end
      while (rep_write_count(d, address, 1'b1) == 0 && rep_inject_arms < 3 &&
             cycle - start < RepWaitLimit) begin
        bad_before = rep_bad_total[d];
        while (rep_bad_total[d] == bad_before && cycle - start < RepWaitLimit) @(posedge clk);
        if (rep_write_count(d, address, 1'b1) == 0) rep_arm_inject(d);
      end
    end
  join_none
  if (rep_option[0] == RepTargetRepair) rep_write(RegRepairReq, 32'(1) << d);
  else rep_sw_program(rep_program[0]);
  rep_wait_events(d, rep_expect_events[d].size(), "session with a CRC error");
  rep_wait_released(d, "session with a CRC error");
  if (rep_option[0] != RepTargetRepair) wait_program_end(watchdog_cycles);
  rep_expect_reg(RegInject, 32'h1, 32'h0, "INJECT.ARM after the session");

  // The block is sent whole before the START that the endpoint applies, the
  // last one, and the engine starts after that START
  engine = rep_option[0] == RepTargetRepair ? rep_shift_rise[d] : rep_test_en_rise[d];
  last_start = rep_start_cycles[d].size() != 0 ? rep_start_cycles[d][$] : -1;
  $display("MEASURE inject_arms=%0d block_bad_sends=%0d block_good_sends=%0d %s", rep_inject_arms,
           rep_write_count(d, address, 1'b1), rep_write_count(d, address, 1'b0),
           $sformatf("last_bad=%0d last_good=%0d last_start=%0d engine=%0d",
                     rep_write_count(d, address, 1'b1) ? rep_bad_cycle[d][address] : -1,
                     rep_write_count(d, address, 1'b0) ? rep_write_cycle[d][address] : -1,
                     last_start, engine));
  if (rep_write_count(d, address, 1'b1) == 0)
    fail($sformatf("no corrupted send of the block WRITE at 0x%03h", address));
  if (rep_write_count(d, address, 1'b0) == 0) begin
    fail("the block WRITE was never sent whole");
  end else begin
    if (last_start < rep_write_cycle[d][address])
      fail("last START sent ahead of the last good send of the block");
    if (engine <= last_start)
      fail($sformatf("engine started at cycle %0d, ahead of the last START at %0d", engine,
                     last_start));
  end
endtask

// Memory session of one domain while the others run function traffic
task automatic rep_inrun();
  /*verilator no_inline_task*/
  logic [31:0] verdicts_before[NumDomains];
  logic [31:0] after;
  int unsigned d;

  d = rep_domain;
  rep_registers();
  rep_sw_program(rep_program[0]);
  wait_program_end(watchdog_cycles);
  rep_clear_program();
  for (int k = 0; k < NumDomains; k++) rep_read(RegVerdict0 + 12'(4 * k), verdicts_before[k]);

  inrun_tested    = 1 << d;
  inrun_pass_only = 1'b1;
  inrun_check     = 1'b1;
  rep_sw_program(rep_program[1]);
  wait_program_end(watchdog_cycles);
  inrun_check = 1'b0;
  expect_program_result(RepProgPass, "in-run memory program");
  for (int k = 0; k < NumDomains; k++) begin
    if (k == d) continue;
    rep_read(RegVerdict0 + 12'(4 * k), after);
    if (after != verdicts_before[k])
      fail($sformatf("VERDICT%0d 0x%08h after the memory session, was 0x%08h", k, after,
                     verdicts_before[k]));
  end
  if (u_inrun.errors != 0) fail($sformatf("%0d in-run monitor errors", u_inrun.errors));
endtask

// Software requests, the repair weight against the budget
task automatic rep_budget_case();
  /*verilator no_inline_task*/
  rep_expect_reg(RegRepairBase, '1, '0, "reset value");
  rep_expect_reg(RegRepairAutoEn, '1, '0, "reset value");
  rep_expect_reg(RegRepairWeight, '1, RepWeightReset, "reset value");
  rep_expect_reg(RegRepairStatus, '1, '0, "reset value");
  rep_registers();
  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;

  // A repair waits while a MEMORY session holds the whole budget
  rep_sw_program(rep_program[0]);
  rep_wait_test_en(0, 16, "memory session");
  rep_write(RegRepairReq, 32'h2);
  for (int k = 0; k < rep_option[0]; k++) begin
    @(posedge clk);
    if (u_device.dom_iso_req[1]) begin
      fail("repair of domain 1 admitted over the budget");
      break;
    end
  end
  rep_expect_reg(RegRepairStatus, 32'h20, 32'h20, "repair waiting for the budget");
  wait_program_end(watchdog_cycles);
  rep_wait_done(4'h2, 4'h2, "repair after the memory session");
  if (rep_iso_rise[1] <= rep_iso_fall[0])
    fail("repair of domain 1 isolated before the memory session released its weight");

  // Three requests at once, two fit the budget
  rep_write(RegRepairWeight, rep_option[1]);
  rep_expect_reg(RegRepairWeight, 32'hFF, rep_option[1], "REPAIR_WEIGHT");
  rep_concurrent_peak  = 0;
  rep_concurrent_check = 1'b1;
  rep_write(RegRepairReq, 32'hD);
  rep_wait_done(4'hF, 4'hF, "three repairs");
  rep_concurrent_check = 1'b0;
  $display("MEASURE repair_peak_isolated=%0d budget=%0d weight=%0d", rep_concurrent_peak,
           rep_budget, rep_option[1]);
  if (rep_concurrent_peak != rep_option[2])
    fail($sformatf("%0d repairs at once, the budget allows %0d", rep_concurrent_peak,
                   rep_option[2]));
  if (rep_iso_rise[3] < rep_iso_rise[0] || rep_iso_rise[3] < rep_iso_rise[2])
    fail("repair of domain 3 admitted ahead of domains 0 and 2");
endtask

// A failed repair, then a power return with automatic repair on
task automatic rep_fail_case();
  /*verilator no_inline_task*/
  int unsigned d;
  int unsigned p;

  d = rep_domain;
  p = rep_option[0];
  rep_registers();

  // Nothing has happened yet that raises an interrupt or an alarm
  repeat (50) @(posedge clk);
  rep_expect_reg(RegIntStatus, RepIntRepairFail | RepIntPowerReturn, '0, "before any repair");
  rep_expect_reg(RegAlarmStatus, '1, '0, "before any repair");
  rep_write(RegIntClear, RepIntRepairFail | RepIntPowerReturn);
  rep_write(RepRegAlarmClear, RepAlarmRepair | RepAlarmPowerReturn);

  @(negedge clk);
  u_device.u_mem.fuse_valid = 1'b1;
  rep_write(RegRepairReq, 32'(1) << d);
  rep_wait_events(d, 1, "failing repair");
  rep_wait_released(d, "failing repair");
  repeat (4) @(posedge clk);
  rep_expect_reg(RegRepairStatus, rep_domain_mask(d), rep_status_field(d, 0, 0, VerdictFail),
                 "failed repair");
  rep_expect_reg(RegIntStatus, RepIntRepairFail, RepIntRepairFail, "failed repair");
  rep_expect_reg(RegAlarmStatus, RepAlarmRepair, RepAlarmRepair, "failed repair");
  if (!u_device.irq || !u_device.fc_alarm)
    fail($sformatf("irq %0b fc_alarm %0b after a failed repair", u_device.irq, u_device.fc_alarm));
  rep_write(RegIntClear, RepIntRepairFail);
  rep_write(RepRegAlarmClear, RepAlarmRepair);
  repeat (4) @(posedge clk);
  if (u_device.irq || u_device.fc_alarm)
    fail($sformatf("irq %0b fc_alarm %0b after the clears", u_device.irq, u_device.fc_alarm));

  // Domain p: repaired, powered down and repaired again on its own request
  rep_write(RegRepairAutoEn, 32'(1) << p);
  rep_write(RegRepairReq, 32'(1) << p);
  rep_wait_events(p, 1, "first repair");
  rep_wait_done(4'(1) << p, 4'(1) << p, "first repair");
  rep_wait_released(p, "first repair");
  rep_power_cycle(p, rep_option[1]);
  repeat (RepPowerSettle) @(posedge clk);
  if (u_device.dom_repair_done[p]) fail("dom_repair_done still high after the power cycle");
  rep_wait_events(p, 2, "repair on power return");
  rep_wait_done(4'(1) << p, 4'(1) << p, "repair on power return");
  rep_wait_released(p, "repair on power return");
  rep_expect_reg(RegIntStatus, RepIntPowerReturn, RepIntPowerReturn, "power return");
  rep_expect_reg(RegAlarmStatus, RepAlarmPowerReturn, RepAlarmPowerReturn, "power return");
  if (!u_device.irq) fail("irq low after a power return");
  rep_write(RegIntClear, RepIntPowerReturn);
  rep_write(RepRegAlarmClear, RepAlarmPowerReturn);

  // The failed domain stays held until software asks again
  if (u_device.dom_repair_done[d]) fail("dom_repair_done high without a passing repair");
  rep_set_chain(d, 0, 0, 0);
  rep_write(RegRepairReq, 32'(1) << d);
  rep_wait_events(d, 2, "second repair");
  rep_wait_done(4'(1) << d, 4'(1) << d, "second repair");
endtask

// ==========================================================================
// Checks at the end
// ==========================================================================

task automatic rep_finish();
  /*verilator no_inline_task*/
  logic [31:0] data;

  // A repair is loaded before its report comes back, so wait for the reports
  for (int d = 0; d < NumDomains; d++) begin
    rep_wait_events(d, rep_expect_events[d].size(), "end");
    rep_wait_released(d, "end");
  end
  repeat (50) @(posedge clk);
  for (int d = 0; d < NumDomains; d++) begin
    int unsigned expected_count;

    expected_count = rep_expect_events[d].size();
    if (u_device.u_fc.count(d) != expected_count)
      fail($sformatf("domain %0d: %0d reports, model %0d", d, u_device.u_fc.count(d),
                     expected_count));
    for (int i = 0; i < expected_count && i < u_device.u_fc.count(d); i++) begin
      if (!rep_expect_events[d][i][u_device.u_fc.verdict_of(d, i)])
        fail($sformatf("domain %0d report %0d: %s, allowed 0x%02h", d, i,
                       u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, i)),
                       rep_expect_events[d][i]));
    end
    for (int m = 0; m < 8; m++) begin
      if (rep_collar_known[d][m] && rep_collar(d, m) != rep_expect_collar[d][m])
        fail($sformatf("domain %0d memory %0d: repair register 0x%011h, model 0x%011h", d, m,
                       rep_collar(d, m), rep_expect_collar[d][m]));
    end
    if (rep_flags_known[d]) begin
      rep_read(RegMemFlags, data);
      if (data[8*d+:8] != rep_expect_flags[d])
        fail($sformatf("MEM_FLAGS of domain %0d 0x%02h, model 0x%02h", d, data[8*d+:8],
                       rep_expect_flags[d]));
    end
    if (rep_updates_known[d] && rep_updates(d) != rep_expect_updates[d])
      fail($sformatf("domain %0d: %0d repair updates, expected %0d", d, rep_updates(d),
                     rep_expect_updates[d]));
    if (rep_silent[d] && rep_packets[d] != 0)
      fail($sformatf("domain %0d: %0d request packets on the ring, expected none", d,
                     rep_packets[d]));
    if (rep_collar_errors(d) != 0)
      fail($sformatf("domain %0d: %0d collar model errors", d, rep_collar_errors(d)));
    if (u_device.responder_errors[d] != 0)
      fail($sformatf("domain %0d: %0d handshake order errors", d, u_device.responder_errors[d]));
    if (u_device.traffic_errors[d] != 0)
      fail($sformatf("domain %0d: %0d traffic errors", d, u_device.traffic_errors[d]));
    if (u_device.dom_iso_req[d]) fail($sformatf("domain %0d not back in function", d));
  end
  if (u_device.dom_repair_done != rep_done_value)
    fail($sformatf("dom_repair_done %04b at the end, expected %04b", u_device.dom_repair_done,
                   rep_done_value));
  if (rep_status_mask != 0) rep_expect_reg(RegRepairStatus, rep_status_mask, rep_status_value,
                                           "end");
  if (rep_int_mask != 0) rep_expect_reg(RegIntStatus, rep_int_mask, rep_int_value, "end");
  if (rep_alarm_mask != 0) begin
    rep_expect_reg(RegAlarmStatus, rep_alarm_mask, rep_alarm_value, "end");
    if ((rep_alarm_value & rep_alarm_mask) != 0 && !u_device.fc_alarm)
      fail("fc_alarm low with an alarm set");
  end
  if (rep_result != 0) expect_program_result(rep_result, "end");
  if (u_device.u_mem.errors != 0)
    fail($sformatf("%0d memory model errors", u_device.u_mem.errors));
  if (u_device.u_apb.timeouts != 0)
    fail($sformatf("%0d APB transfers without PREADY", u_device.u_apb.timeouts));
  for (int d = 0; d < NumDomains; d++)
    $display("MEASURE domain=%0d reports=%0d updates=%0d starts=%0d", d, u_device.u_fc.count(d),
             rep_updates(d), rep_start_kinds[d].size());
  $display("MEASURE cycles=%0d fuse_beats=%0d port_errors=%0d", cycle, u_device.u_mem.fuse_beats,
           rep_port_errors);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask

// ==========================================================================
// Entry
// ==========================================================================

task automatic repair_case();
  /*verilator no_inline_task*/
  for (int d = 0; d < NumDomains; d++) begin
    rep_iso_rise[d] = -1;
    rep_iso_fall[d] = -1;
    rep_test_en_rise[d] = -1;
    rep_shift_rise[d] = -1;
  end
  rep_model_setup();
  case (rep_kind)
    RepBoot: rep_boot();
    RepBootRst: rep_boot_rst();
    RepBootPwr: rep_boot_power();
    RepKeep: rep_keep();
    RepStuck: rep_stuck();
    RepFlags: rep_flags();
    RepDisturb: rep_disturb_case();
    RepCrc: rep_crc();
    RepInrun: rep_inrun();
    RepBudget: rep_budget_case();
    RepFail: rep_fail_case();
    default: fail($sformatf("unknown repair case kind %0d", rep_kind));
  endcase
  rep_finish();
endtask
