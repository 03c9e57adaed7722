// ============================================================================
// tb_top_mem.svh
// Memory BIST and repair cases of tb_top
// ============================================================================

// ==========================================================================
// Constants
// ==========================================================================

localparam logic [11:0] MemRegRepairStatus = 12'h0D0;
localparam logic [11:0] MemRegMemFlags = 12'h0D4;
localparam logic [11:0] MemRegBaseKeyOff = 12'h018;

localparam int unsigned MemAbortPin = 1;
localparam int unsigned MemPor = 3;
localparam int unsigned MemRst = 4;
localparam int unsigned MemPower = 5;
localparam int unsigned MemPhaseMemory = 1;
localparam int unsigned MemPhaseRepair = 2;
localparam int unsigned MemPhaseUpdate = 3;
localparam int unsigned MemPhaseEnded = 4;
localparam int unsigned MemPhaseInRst = 5;

// Cycles allowed for an output to reach its reset value after a power
// loss: two edges through the synchronizer, two more to the cluster reset
// request and one for the reset itself
localparam int unsigned MemPowerDropCycles = 5;

// The abort travels from the pin through the scheduler and the ring
localparam int unsigned MemAbortCycles = 400;

// ==========================================================================
// Case data
// ==========================================================================

typedef struct {
  string       key;
  logic [63:0] field[NumFields];
  string       label;
} mem_line_t;

typedef struct {
  int unsigned            domain;
  int unsigned            slot;
  int unsigned            memory;
  jlb_tb_mem_pkg::mem_fault_t fault;
} mem_slot_fault_t;

typedef struct {
  logic [15:0] address;
  logic [15:0] head1;
  logic [63:0] bits;
} mem_log_entry_t;

bit              mem_mode;
bit              mem_boot;
bit              mem_clear_each;
bit              mem_flags_each;
bit              mem_popper_on;
bit              mem_reader_stop;
bit              mem_reader_done;
logic [NumDomains-1:0] mem_iso_q;
mem_line_t       mem_steps         [$];
mem_line_t       mem_expects       [$];
mem_slot_fault_t mem_slot_faults   [$];

// Per domain: fail log entries as read, and how many had been read when
// each report arrived
mem_log_entry_t  mem_log           [NumDomains] [$];
int unsigned     mem_log_boundary  [NumDomains] [$];
int unsigned     mem_iso_count     [NumDomains];
int unsigned     mem_flags_checked;
int unsigned     mem_apb_before_done;
logic [NumDomains-1:0] mem_guard_done;
int unsigned     mem_writes        [NumDomains] [int unsigned];
semaphore        mem_apb_lock;

// ==========================================================================
// Models of each domain, reached through a case on the domain
// ==========================================================================

task automatic mem_set_geometry(input int unsigned d, input int unsigned m,
                                input int unsigned words, input int unsigned width,
                                input int unsigned col_bits, input int unsigned latency);
  /*verilator no_inline_task*/
  case (d)
    0: u_device.gen_domain[0].u_memory.set_geometry(m, words, width, col_bits, latency);
    1: u_device.gen_domain[1].u_memory.set_geometry(m, words, width, col_bits, latency);
    2: u_device.gen_domain[2].u_memory.set_geometry(m, words, width, col_bits, latency);
    default: u_device.gen_domain[3].u_memory.set_geometry(m, words, width, col_bits, latency);
  endcase
endtask

task automatic mem_add_fault(input int unsigned d, input int unsigned m,
                             input jlb_tb_mem_pkg::mem_fault_t fault);
  /*verilator no_inline_task*/
  case (d)
    0: u_device.gen_domain[0].u_memory.add_fault(m, fault);
    1: u_device.gen_domain[1].u_memory.add_fault(m, fault);
    2: u_device.gen_domain[2].u_memory.add_fault(m, fault);
    default: u_device.gen_domain[3].u_memory.add_fault(m, fault);
  endcase
endtask

task automatic mem_clear(input int unsigned d, input bit storage);
  /*verilator no_inline_task*/
  case (d)
    0: begin
      u_device.gen_domain[0].u_memory.clear_faults();
      if (storage) u_device.gen_domain[0].u_memory.clear_storage();
    end
    1: begin
      u_device.gen_domain[1].u_memory.clear_faults();
      if (storage) u_device.gen_domain[1].u_memory.clear_storage();
    end
    2: begin
      u_device.gen_domain[2].u_memory.clear_faults();
      if (storage) u_device.gen_domain[2].u_memory.clear_storage();
    end
    default: begin
      u_device.gen_domain[3].u_memory.clear_faults();
      if (storage) u_device.gen_domain[3].u_memory.clear_storage();
    end
  endcase
endtask

task automatic mem_set_chain(input int unsigned d, input int unsigned kind,
                             input int unsigned stage, input int unsigned value,
                             input int unsigned extra);
  /*verilator no_inline_task*/
  case (d)
    0: begin
      if (kind != 0)
        u_device.gen_domain[0].u_memory.set_chain_fault(
            jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
      if (extra != 0) u_device.gen_domain[0].u_memory.extra_stages = extra;
    end
    1: begin
      if (kind != 0)
        u_device.gen_domain[1].u_memory.set_chain_fault(
            jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
      if (extra != 0) u_device.gen_domain[1].u_memory.extra_stages = extra;
    end
    2: begin
      if (kind != 0)
        u_device.gen_domain[2].u_memory.set_chain_fault(
            jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
      if (extra != 0) u_device.gen_domain[2].u_memory.extra_stages = extra;
    end
    default: begin
      if (kind != 0)
        u_device.gen_domain[3].u_memory.set_chain_fault(
            jlb_tb_mem_pkg::chain_fault_kind_e'(kind), stage, value[0]);
      if (extra != 0) u_device.gen_domain[3].u_memory.extra_stages = extra;
    end
  endcase
endtask

task automatic mem_set_stuck(input int unsigned d, input logic [63:0] mask,
                             input logic [63:0] value);
  /*verilator no_inline_task*/
  case (d)
    0: begin
      u_device.gen_domain[0].u_memory.rdata_stuck_mask  = mask;
      u_device.gen_domain[0].u_memory.rdata_stuck_value = value;
    end
    1: begin
      u_device.gen_domain[1].u_memory.rdata_stuck_mask  = mask;
      u_device.gen_domain[1].u_memory.rdata_stuck_value = value;
    end
    2: begin
      u_device.gen_domain[2].u_memory.rdata_stuck_mask  = mask;
      u_device.gen_domain[2].u_memory.rdata_stuck_value = value;
    end
    default: begin
      u_device.gen_domain[3].u_memory.rdata_stuck_mask  = mask;
      u_device.gen_domain[3].u_memory.rdata_stuck_value = value;
    end
  endcase
endtask

task automatic mem_set_allowed(input logic [NumDomains-1:0] memory,
                               input logic [NumDomains-1:0] repair);
  /*verilator no_inline_task*/
  u_device.gen_domain[0].u_memory.memory_allowed = memory[0];
  u_device.gen_domain[1].u_memory.memory_allowed = memory[1];
  u_device.gen_domain[2].u_memory.memory_allowed = memory[2];
  u_device.gen_domain[3].u_memory.memory_allowed = memory[3];
  u_device.gen_domain[0].u_memory.repair_allowed = repair[0];
  u_device.gen_domain[1].u_memory.repair_allowed = repair[1];
  u_device.gen_domain[2].u_memory.repair_allowed = repair[2];
  u_device.gen_domain[3].u_memory.repair_allowed = repair[3];
endtask

function automatic logic [40:0] mem_collar_register(input int unsigned d, input int unsigned m);
  case (d)
    0: return u_device.gen_domain[0].u_memory.repair_loaded[m];
    1: return u_device.gen_domain[1].u_memory.repair_loaded[m];
    2: return u_device.gen_domain[2].u_memory.repair_loaded[m];
    default: return u_device.gen_domain[3].u_memory.repair_loaded[m];
  endcase
endfunction

function automatic int unsigned mem_model_counts(input int unsigned d, input bit updates);
  case (d)
    0: return updates ? u_device.gen_domain[0].u_memory.update_pulses :
        u_device.gen_domain[0].u_memory.errors;
    1: return updates ? u_device.gen_domain[1].u_memory.update_pulses :
        u_device.gen_domain[1].u_memory.errors;
    2: return updates ? u_device.gen_domain[2].u_memory.update_pulses :
        u_device.gen_domain[2].u_memory.errors;
    default: return updates ? u_device.gen_domain[3].u_memory.update_pulses :
        u_device.gen_domain[3].u_memory.errors;
  endcase
endfunction

function automatic longint mem_test_en_cycles(input int unsigned d);
  case (d)
    0: return u_device.gen_domain[0].u_memory.test_en_cycles;
    1: return u_device.gen_domain[1].u_memory.test_en_cycles;
    2: return u_device.gen_domain[2].u_memory.test_en_cycles;
    default: return u_device.gen_domain[3].u_memory.test_en_cycles;
  endcase
endfunction

// ==========================================================================
// Settings
// ==========================================================================

function automatic jlb_tb_mem_pkg::mem_fault_t mem_fault_of(input logic [63:0] field[NumFields]);
  jlb_tb_mem_pkg::mem_fault_t fault;

  fault.kind       = jlb_tb_mem_pkg::fault_kind_e'(field[3][1:0]);
  fault.address    = field[4][15:0];
  fault.bit_index  = field[4][21:16];
  fault.value      = field[4][24];
  fault.rising     = field[4][25];
  fault.inversion  = field[4][26];
  fault.victim     = field[5][15:0];
  fault.victim_bit = field[5][21:16];
  return fault;
endfunction

task automatic mem_read_settings();
  /*verilator no_inline_task*/
  int           fd;
  int           count;
  mem_line_t    entry;
  string        path;
  bit           in_steps;

  mem_mode = 1'b0;
  mem_apb_lock = new(1);
  path = {casedir, "/", case_name, ".mcfg"};
  fd = $fopen(path, "r");
  if (fd == 0) return;
  mem_mode = 1'b1;
  in_steps = 1'b0;
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%s %h %h %h %h %h %h %s\n", entry.key, entry.field[0], entry.field[1],
                    entry.field[2], entry.field[3], entry.field[4], entry.field[5], entry.label);
    if (count < 8) break;
    if (entry.key.substr(0, 4) == "step_") begin
      if (entry.key != "step_end") mem_steps.push_back(entry);
      continue;
    end
    if (entry.key.substr(0, 3) == "exp_") begin
      mem_expects.push_back(entry);
      continue;
    end
    case (entry.key)
      "mem_boot": begin
        mem_boot = entry.field[0][0];
        if (mem_boot && entry.field[1][31:0] != BootRepairBase)
          fail($sformatf("boot case wants the repair table at 0x%08h, the bench has 0x%08h",
                         entry.field[1], BootRepairBase));
        if (mem_boot != (BootRepairAuto != 0))
          fail("boot repair cases run on the boot bench and only there");
      end
      "mem_geometry":
      mem_set_geometry(entry.field[0], entry.field[1], entry.field[2], entry.field[3],
                       entry.field[4], entry.field[5]);
      "mem_extra": mem_set_chain(entry.field[0], 0, 0, 0, entry.field[1]);
      "mem_chain_fault":
      mem_set_chain(entry.field[0], entry.field[1], entry.field[2], entry.field[3], 0);
      "mem_rdata_stuck": mem_set_stuck(entry.field[0], entry.field[1], entry.field[2]);
      "mem_fault": begin
        if (entry.field[1] == 'hFF) mem_add_fault(entry.field[0], entry.field[2],
                                                   mem_fault_of(entry.field));
        else
          mem_slot_faults.push_back('{entry.field[0], entry.field[1], entry.field[2],
                                      mem_fault_of(entry.field)});
      end
      "mem_clear_each": mem_clear_each = 1'b1;
      "mem_fuse": u_device.u_mem.set_fuse_shadow(entry.field[0][31:0], entry.field[1][31:0]);
      "mem_fuse_extra": u_device.u_mem.add_region(entry.field[0][31:0], entry.field[1][31:0],
                                                  "fuse_shadow_extra");
      "mem_program", "end": ;
      default: fail($sformatf("unknown memory setting %s", entry.key));
    endcase
  end
  $fclose(fd);
endtask

// Faults of a session are set when its domain is isolated
always @(posedge clk) begin
  for (int d = 0; d < NumDomains; d++) begin
    if (mem_mode && u_device.dom_iso_req[d] && !mem_iso_q[d]) begin
      if (mem_slot_faults.size() != 0) begin
        mem_clear(d, mem_clear_each);
        foreach (mem_slot_faults[k]) begin
          if (mem_slot_faults[k].domain == d && mem_slot_faults[k].slot == mem_iso_count[d])
            mem_add_fault(d, mem_slot_faults[k].memory, mem_slot_faults[k].fault);
        end
      end
      mem_iso_count[d]++;
    end
  end
end

// ==========================================================================
// Register access shared by the steps and the fail log reader
// ==========================================================================

task automatic mem_read(input logic [11:0] address, output logic [31:0] data);
  /*verilator no_inline_task*/
  mem_apb_lock.get(1);
  u_device.u_apb.read(address, data);
  mem_apb_lock.put(1);
endtask

task automatic mem_write(input logic [11:0] address, input logic [31:0] data);
  /*verilator no_inline_task*/
  mem_apb_lock.get(1);
  u_device.u_apb.write(address, data);
  mem_apb_lock.put(1);
endtask

// ==========================================================================
// Port observation
// ==========================================================================

// Kind of the session each domain runs, from the START WRITE on the host
// link, until its isolation ends. The collars allow bus and chain moves in
// MEMORY and REPAIR sessions only.
logic [1:0]            mem_kind      [NumDomains];
bit                    mem_kind_seen [NumDomains];
logic [10:0]           mem_pkt_addr;
logic [3:0]            mem_pkt_dst;
bit                    mem_pkt_write;
int unsigned           mem_pkt_word;

always @(posedge clk) begin
  ring_flit_t flit;
  pkt_hdr_t   header;
  ep_ctrl_t   ctrl;

  flit = u_device.u_dut.u_host.host_ring_flit;
  if (mem_mode && flit.valid) begin
    if (flit.sop) begin
      header        = pkt_hdr_t'(flit.data);
      mem_pkt_write = header.op == OP_WRITE && header.dst < NumDomains;
      mem_pkt_addr  = header.addr;
      mem_pkt_dst   = header.dst;
      mem_pkt_word  = 0;
    end else if (mem_pkt_write && !flit.eop) begin
      ctrl = ep_ctrl_t'(flit.data);
      if (32'(mem_pkt_addr) + mem_pkt_word == 32'(EpCtrl) && ctrl.start) begin
        mem_kind[mem_pkt_dst] = ctrl.kind;
        mem_kind_seen[mem_pkt_dst] = 1'b1;
      end
      mem_pkt_word++;
    end
  end
  for (int d = 0; d < NumDomains; d++)
    if (mem_mode && mem_iso_q[d] && !u_device.dom_iso_req[d]) mem_kind_seen[d] = 1'b0;
  if (mem_mode) begin
    mem_set_allowed({mem_kind_seen[3] && mem_kind[3] == KIND_MEMORY,
                     mem_kind_seen[2] && mem_kind[2] == KIND_MEMORY,
                     mem_kind_seen[1] && mem_kind[1] == KIND_MEMORY,
                     mem_kind_seen[0] && mem_kind[0] == KIND_MEMORY},
                    {mem_kind_seen[3] && mem_kind[3] == KIND_REPAIR,
                     mem_kind_seen[2] && mem_kind[2] == KIND_REPAIR,
                     mem_kind_seen[1] && mem_kind[1] == KIND_REPAIR,
                     mem_kind_seen[0] && mem_kind[0] == KIND_REPAIR});
  end
end

always @(posedge clk) begin
  pkt_hdr_t header;
  ring_flit_t flit;

  mem_iso_q <= u_device.dom_iso_req;
  if (mem_mode && por_n) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (mem_guard_done[d] && u_device.dom_mem_test_en[d] && !u_device.dom_repair_done[d])
        fail($sformatf("domain %0d: memory test enable high with its repair not loaded", d));
    end
    if (u_device.apb_psel && u_device.dom_repair_done != '1) mem_apb_before_done++;

    // Request headers to the endpoints
    flit = u_device.u_dut.u_host.host_ring_flit;
    header = pkt_hdr_t'(flit.data);
    if (flit.valid && flit.sop && header.op == OP_WRITE && header.dst < NumDomains)
      mem_writes[header.dst][header.addr]++;
  end
end

task automatic mem_check_quiet(input int unsigned d, input bit repair_only, input string step);
  /*verilator no_inline_task*/
  if (!repair_only &&
      (u_device.dom_mem_test_en[d] || u_device.dom_mem_we[d] || u_device.dom_mem_re[d] ||
       u_device.dom_mem_sel[d] != '0 || u_device.dom_mem_addr[d] != '0 ||
       u_device.dom_mem_wdata[d] != '0))
    fail($sformatf("%s: memory outputs of domain %0d not at their reset values", step, d));
  if (u_device.dom_rep_shift[d] || u_device.dom_rep_update[d] || u_device.dom_rep_si[d])
    fail($sformatf("%s: repair chain outputs of domain %0d not at their reset values", step, d));
endtask

// ==========================================================================
// Fail log reader
// ==========================================================================

// Entries of a session are in the log before its report, and the next
// session of the domain starts after it. At every report the log is read
// empty, so the entries read by then belong to that report or earlier ones.
task automatic mem_pop_log();
  /*verilator no_inline_task*/
  logic [31:0] word[4];
  int unsigned d;

  forever begin
    mem_read(RegFailLog0, word[0]);
    if (!word[0][31]) break;
    mem_read(RegFailLog1, word[1]);
    mem_read(RegFailLog2, word[2]);
    mem_read(RegFailLog3, word[3]);
    mem_write(RegFailPop, 32'h1);
    d = word[0][25:24];
    if (!word[0][29]) fail($sformatf("fail log entry of domain %0d with KIND 0", d));
    mem_log[d].push_back('{word[0][15:0], word[1][15:0], {word[3], word[2]}});
  end
endtask

task automatic mem_log_reader();
  /*verilator no_inline_task*/
  int unsigned seen;
  int unsigned now;
  int unsigned d;

  seen = 0;
  forever begin
    bit last;

    repeat (8) @(posedge clk);
    if (!mem_popper_on || !por_n || !rst_n) continue;
    last = mem_reader_stop;
    now = u_device.u_fc.events.size();
    mem_pop_log();
    while (seen < now) begin
      d = u_device.u_fc.events[seen].domain;
      mem_log_boundary[d].push_back(mem_log[d].size());
      if (mem_flags_each) mem_check_flags_of(d, mem_log_boundary[d].size() - 1);
      seen++;
    end
    if (last) break;
  end
  mem_reader_done = 1'b1;
endtask

// MEM_FLAGS right after a report, unless the domain's next session has
// been admitted since
task automatic mem_check_flags_of(input int unsigned d, input int unsigned ordinal);
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned isolations;

  foreach (mem_expects[k]) begin
    if (mem_expects[k].key == "exp_mem_session" && mem_expects[k].field[0] == d &&
        mem_expects[k].field[1] == ordinal) begin
      isolations = mem_iso_count[d];
      mem_read(MemRegMemFlags, data);
      if (mem_iso_count[d] != isolations) return;
      mem_flags_checked++;
      if (data[8*d+:8] != mem_expects[k].field[2][7:0])
        fail($sformatf("domain %0d report %0d: MEM_FLAGS 0x%02h, model 0x%02h", d, ordinal,
                       data[8*d+:8], mem_expects[k].field[2][7:0]));
    end
  end
endtask

// ==========================================================================
// Steps
// ==========================================================================

task automatic mem_wait_program();
  /*verilator no_inline_task*/
  logic   [31:0] status;
  logic   [31:0] int_status;
  longint        start;
  bit            seen_busy;

  start = cycle;
  seen_busy = 1'b0;
  forever begin
    repeat (64) @(posedge clk);
    mem_read(RegStatus, status);
    mem_read(RegIntStatus, int_status);
    if ((status & StatusBusy) || (int_status & IntProgEnd)) seen_busy = 1'b1;
    if (seen_busy && !(status & StatusBusy)) break;
    if (!seen_busy && cycle - start > 5000) begin
      fail("no program started");
      break;
    end
    if (cycle - start > watchdog_cycles) begin
      fail($sformatf("program still busy after %0d cycles", watchdog_cycles));
      break;
    end
  end
  mem_write(RegIntClear, IntProgEnd);
endtask

task automatic mem_wait_events(input int unsigned d, input int unsigned count);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while (u_device.u_fc.count(d) < count && cycle - start < watchdog_cycles) @(posedge clk);
  if (u_device.u_fc.count(d) < count)
    fail($sformatf("domain %0d: %0d reports, waited for %0d", d, u_device.u_fc.count(d), count));
endtask

task automatic mem_wait_done(input logic [3:0] mask, input logic [3:0] value);
  /*verilator no_inline_task*/
  longint start;

  start = cycle;
  while ((u_device.dom_repair_done & mask) != value && cycle - start < watchdog_cycles)
    @(posedge clk);
  if ((u_device.dom_repair_done & mask) != value)
    fail($sformatf("dom_repair_done 0x%h, waited for 0x%h under 0x%h", u_device.dom_repair_done,
                   value, mask));
endtask

// First access after a disturbance, in the first cycle after its release
task automatic mem_first_access(input int unsigned kind, input int unsigned d);
  /*verilator no_inline_task*/
  logic [31:0] data;

  @(posedge clk);
  if (kind == MemPor || kind == MemRst) begin
    mem_read(RegId, data);
    if (data !== IdValue) fail($sformatf("first access after the reset: ID reads 0x%08h", data));
  end else begin
    mem_read(MemRegRepairStatus, data);
    if (kind == MemPower && data[d]) fail("REPAIR_STATUS.DONE set in the first cycle after power");
  end
  $display("memory: first access at cycle %0d after the release", cycle);
endtask

task automatic mem_wait_phase(input int unsigned phase, input int unsigned d,
                              input int unsigned length, input int unsigned offset,
                              input int unsigned shifts);
  /*verilator no_inline_task*/
  ring_flit_t   flit;
  pkt_hdr_t     header;
  status_word_t word;
  bit           status_packet;
  int unsigned  index;
  longint       start;

  start = cycle;
  case (phase)
    MemPhaseMemory: begin
      while (!u_device.dom_mem_test_en[d] && cycle - start < watchdog_cycles) @(posedge clk);
      repeat (length) @(posedge clk);
      if (!u_device.dom_mem_test_en[d]) fail("disturbance: memory test not running");
    end
    MemPhaseRepair: begin
      while (!u_device.dom_rep_shift[d] && cycle - start < watchdog_cycles) @(posedge clk);
      repeat (length) @(posedge clk);
      if (!u_device.dom_rep_shift[d]) fail("disturbance: repair chain not shifting");
    end
    // Offset 8 drops the power in the cycle after the last shift cycle, so
    // offsets around it place the synchronized power flag on the update
    MemPhaseUpdate: begin
      while (!u_device.dom_rep_shift[d] && cycle - start < watchdog_cycles) @(posedge clk);
      repeat (shifts + offset - 8) @(posedge clk);
    end
    MemPhaseEnded: begin
      status_packet = 1'b0;
      index = 0;
      forever begin
        @(posedge clk);
        if (cycle - start > watchdog_cycles) break;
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
            $display("memory: ENDED status 0x%08h of domain %0d on the return link", flit.data, d);
            break;
          end
        end
      end
      repeat (offset) @(posedge clk);
    end
    default: ;
  endcase
  if (cycle - start > watchdog_cycles) fail("disturbance: phase never reached");
endtask

task automatic mem_disturb(input int unsigned kind, input int unsigned phase,
                           input int unsigned d, input int unsigned length,
                           input int unsigned offset, input int unsigned shifts);
  /*verilator no_inline_task*/
  logic [NumDomains-1:0] done_before;
  int unsigned           updates;
  longint                start;

  if (phase == MemPhaseInRst) begin
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
  end else begin
    mem_wait_phase(phase, d, length, offset, shifts);
  end
  done_before = u_device.dom_repair_done;
  updates = mem_model_counts(d, 1'b1);
  $display("memory: disturbance %0d in phase %0d on domain %0d at cycle %0d", kind, phase, d,
           cycle);

  case (kind)
    MemAbortPin: begin
      @(negedge clk);
      u_device.abort_req = 1'b1;
      start = cycle;
      while (u_device.dom_mem_test_en[d] || u_device.dom_rep_shift[d]) begin
        @(posedge clk);
        if (cycle - start > MemAbortCycles) begin
          fail("abort: memory or repair outputs still moving");
          break;
        end
      end
      @(posedge clk);
      mem_check_quiet(d, 1'b0, "abort");
      repeat (length) @(posedge clk);
      @(negedge clk);
      u_device.abort_req = 1'b0;
    end
    MemPor, MemRst: begin
      @(negedge clk);
      if (kind == MemPor) por_n = 1'b0;
      else rst_n = 1'b0;
      @(posedge clk);

      // The cluster units take rst_n at the second edge
      if (kind == MemRst) @(posedge clk);
      #0.1;
      for (int k = 0; k < NumDomains; k++) mem_check_quiet(k, 1'b0, "reset");
      if (kind == MemPor && u_device.dom_repair_done != '0)
        fail("por_n: dom_repair_done not cleared");
      for (int k = 0; k < length; k++) begin
        @(posedge clk);
        if (kind == MemRst && u_device.dom_repair_done != done_before)
          fail("rst_n: dom_repair_done changed during the reset");
      end
      @(negedge clk);
      por_n = 1'b1;
      rst_n = 1'b1;
    end
    MemPower: begin
      @(negedge clk);
      u_device.dom_pwr_on[d] = 1'b0;
      if (phase == MemPhaseUpdate)
        fork
          begin
            for (int k = 0; k < 8; k++) begin
              @(posedge clk);
              if (u_device.dom_rep_update[d])
                $display("memory: repair update at edge %0d after the power drop", k + 1);
            end
          end
        join_none
      repeat (MemPowerDropCycles) @(posedge clk);
      #0.1;
      mem_check_quiet(d, 1'b0, "power-down");
      repeat (MemPowerDropCycles) @(posedge clk);
      if (u_device.dom_repair_done[d]) fail("power-down: dom_repair_done still high");
      repeat (length) @(posedge clk);
      @(negedge clk);
      u_device.dom_pwr_on[d] = 1'b1;
      if (phase == MemPhaseInRst) begin
        repeat (4) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    default: fail($sformatf("unknown disturbance %0d", kind));
  endcase
  if (kind != MemAbortPin && mem_model_counts(d, 1'b1) != updates &&
      phase != MemPhaseUpdate)
    fail("repair update given after the disturbance");
  mem_first_access(kind, d);
endtask

task automatic mem_measure(input int unsigned d, input longint expected);
  /*verilator no_inline_task*/
  longint iso_cycle;
  longint rise;
  longint high;

  wait (u_device.dom_iso_ack[d]);
  iso_cycle = cycle;
  wait (u_device.dom_mem_test_en[d]);
  rise = cycle;
  high = 0;
  while (u_device.dom_mem_test_en[d]) begin
    @(posedge clk);
    #0.1;
    high++;
  end
  $display("MEASURE memory_session_cycles=%0d formula=%0d iso_ack_to_test_en=%0d", high,
           expected, rise - iso_cycle);
  if (high != expected)
    fail($sformatf("memory session: test enable high for %0d cycles, the formula gives %0d",
                   high, expected));
endtask

// The request after the EP_CFG2 WRITE is the one to corrupt. INJECT is
// written when the scheduler channel offers that WRITE, delayed by the
// case, because the host takes the next request within a few cycles and
// an APB write takes about as long.
task automatic mem_arm_inject(input int unsigned d, input int unsigned delay);
  /*verilator no_inline_task*/
  chan_cmd_t command;

  forever begin
    @(posedge clk);
    command = chan_cmd_t'(u_device.u_dut.u_host.chan_host_req_data[d]);
    if (u_device.u_dut.u_host.chan_host_req_valid[d] && command.op == OP_WRITE &&
        command.addr == EpCfg2)
      break;
  end
  repeat (delay) @(posedge clk);
  mem_write(RegInject, 32'h1 | (32'(OpWrite) << 4) | (32'(d) << 8));
  $display("memory: INJECT armed for domain %0d at cycle %0d", d, cycle);
endtask

task automatic mem_run_step(input mem_line_t s);
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned d;

  d = s.field[0];
  case (s.key)
    "step_fuse_valid": begin
      @(negedge clk);
      u_device.u_mem.fuse_valid = s.field[0][0];
    end
    "step_fuse_hold": begin
      for (int k = 0; k < s.field[0]; k++) begin
        @(posedge clk);
        if (u_device.dom_iso_req != '0) fail("repair admitted while fuse_shadow_valid is low");
      end
      if (u_device.u_mem.fuse_beats != 0)
        fail($sformatf("%0d reads of the fuse shadow before it was valid",
                       u_device.u_mem.fuse_beats));
    end
    "step_apb_write": begin
      mem_popper_on = 1'b1;
      mem_write(s.field[0][11:0], s.field[1][31:0]);
    end
    "step_expect_reg": begin
      mem_popper_on = 1'b1;
      mem_read(s.field[0][11:0], data);
      if ((data & s.field[1][31:0]) != s.field[2][31:0])
        fail($sformatf("%s: register 0x%03h reads 0x%08h, model 0x%08h under 0x%08h", s.label,
                       s.field[0], data, s.field[2], s.field[1]));
    end
    "step_expect_collar": begin
      if (mem_collar_register(s.field[0], s.field[1]) != s.field[2][40:0])
        fail($sformatf("domain %0d memory %0d: repair register 0x%011h, model 0x%011h",
                       s.field[0], s.field[1], mem_collar_register(s.field[0], s.field[1]),
                       s.field[2]));
    end
    "step_sw_program", "step_sw_start": begin
      mem_popper_on = 1'b1;
      mem_write(RegBaseSw, s.field[0][31:0]);
      mem_write(RegTrigEn, TrigEnSw);
      mem_write(RegCtrl, CtrlSwStart);
    end
    "step_keyoff_program": begin
      mem_popper_on = 1'b1;
      mem_write(MemRegBaseKeyOff, s.field[0][31:0]);
      mem_write(RegTrigEn, TrigEnKeyOff);
      pulse_key_off();
    end
    "step_wait_program": mem_wait_program();
    "step_wait_events": mem_wait_events(s.field[0], s.field[1]);
    "step_wait_done": mem_wait_done(s.field[0][3:0], s.field[1][3:0]);
    "step_wait_test_en": begin
      while (!u_device.dom_mem_test_en[d]) @(posedge clk);
      repeat (s.field[1]) @(posedge clk);
    end
    "step_power_cycle": begin
      @(negedge clk);
      u_device.dom_pwr_on[d] = 1'b0;
      repeat (s.field[1]) @(posedge clk);
      @(negedge clk);
      u_device.dom_pwr_on[d] = 1'b1;
      $display("memory: domain %0d power cycled at cycle %0d", d, cycle);
    end
    "step_disturb":
    mem_disturb(s.field[0], s.field[1], s.field[2], s.field[3], s.field[4], s.field[5]);
    "step_inrun": begin
      inrun_tested = s.field[0];
      inrun_check  = 1'b1;
    end
    "step_measure": fork
      mem_measure(s.field[0], s.field[1]);
    join_none
    "step_arm_inject": fork
      mem_arm_inject(s.field[0], s.field[1]);
    join_none
    "step_guard_done": mem_guard_done = s.field[0][3:0];
    "step_expect_waiting": begin
      // The domain's descriptor waits at the head behind its pending repair
      for (int k = 0; k < s.field[1]; k++) begin
        @(posedge clk);
        if (u_device.dom_iso_req[d] || u_device.dom_repair_done[d])
          fail($sformatf("domain %0d left waiting while its repair is pending", d));
      end
      if (u_device.u_fc.count(d) != 1)
        fail($sformatf("domain %0d: %0d reports while its descriptor waits", d,
                       u_device.u_fc.count(d)));
    end
    "step_flags_each": mem_flags_each = 1'b1;
    "step_expect_done_port": begin
      if ((u_device.dom_repair_done & s.field[0][3:0]) != s.field[1][3:0])
        fail($sformatf("dom_repair_done 0x%h, model 0x%h under 0x%h", u_device.dom_repair_done,
                       s.field[1], s.field[0]));
    end
    default: fail($sformatf("unknown memory step %s", s.key));
  endcase
endtask

// ==========================================================================
// Checks at the end
// ==========================================================================

task automatic mem_check_events();
  /*verilator no_inline_task*/
  int unsigned allowed[NumDomains][$];
  int unsigned any_pass;
  int unsigned verdict;

  any_pass = 0;
  foreach (mem_expects[k]) begin
    if (mem_expects[k].key == "exp_event")
      allowed[mem_expects[k].field[0]].push_back(mem_expects[k].field[1]);
    if (mem_expects[k].key == "exp_events_any_pass") any_pass = mem_expects[k].field[0];
  end
  for (int d = 0; d < NumDomains; d++) begin
    if (any_pass[d]) begin
      for (int i = 0; i < u_device.u_fc.count(d); i++)
        if (u_device.u_fc.verdict_of(d, i) != VerdictPass)
          fail($sformatf("domain %0d report %0d: %s", d, i,
                         u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, i))));
      if (u_device.u_fc.count(d) > 1)
        fail($sformatf("domain %0d: %0d reports, at most one", d, u_device.u_fc.count(d)));
      continue;
    end
    if (u_device.u_fc.count(d) != allowed[d].size())
      fail($sformatf("domain %0d: %0d reports, model %0d", d, u_device.u_fc.count(d),
                     allowed[d].size()));
    for (int i = 0; i < allowed[d].size() && i < u_device.u_fc.count(d); i++) begin
      verdict = u_device.u_fc.verdict_of(d, i);
      if (!allowed[d][i][verdict])
        fail($sformatf("domain %0d report %0d: %s, model allows 0x%02h", d, i,
                       u_device.u_fc.verdict_name(verdict), allowed[d][i]));
    end
  end
endtask

// Each report takes the entries read up to its boundary. A session with
// more than eight failing reads logs at least eight of them.
task automatic mem_check_log();
  /*verilator no_inline_task*/
  int unsigned first;
  int unsigned last;
  int unsigned records;
  int unsigned total;
  int unsigned next;
  int unsigned count;
  bit          found;
  bit          prefix_only;
  mem_log_entry_t expected[$];

  for (int d = 0; d < NumDomains; d++) begin
    prefix_only = 1'b0;
    foreach (mem_expects[k])
      if (mem_expects[k].key == "exp_log_prefix" && mem_expects[k].field[0] == d)
        prefix_only = 1'b1;
    first = 0;
    for (int ordinal = 0; ordinal <= mem_log_boundary[d].size(); ordinal++) begin
      last = ordinal < mem_log_boundary[d].size() ? mem_log_boundary[d][ordinal] :
          mem_log[d].size();
      found = 1'b0;
      expected.delete();
      total = 0;
      foreach (mem_expects[k]) begin
        if (mem_expects[k].field[0] != d || mem_expects[k].field[1] != ordinal) continue;
        if (mem_expects[k].key == "exp_mem_session") begin
          found = 1'b1;
          total = mem_expects[k].field[3];
        end
        if (mem_expects[k].key == "exp_mem_record")
          expected.push_back('{mem_expects[k].field[3][15:0], mem_expects[k].field[2][15:0],
                               mem_expects[k].field[4]});
      end
      count = last - first;
      records = expected.size();
      if (!found && count != 0)
        fail($sformatf("domain %0d report %0d: %0d fail log entries, no failing memory session",
                       d, ordinal, count));
      if (found && !prefix_only &&
          (count < (total < 8 ? total : 8) || count > records))
        fail($sformatf("domain %0d report %0d: %0d fail log entries for %0d failing reads", d,
                       ordinal, count, total));
      for (int i = 0; i < count && i < records; i++) begin
        mem_log_entry_t seen;

        seen = mem_log[d][first+i];
        if (seen != expected[i])
          fail($sformatf({"domain %0d report %0d entry %0d: address %0d head 0x%04h bits ",
                          "0x%016h, model %0d 0x%04h 0x%016h"}, d, ordinal, i, seen.address,
                         seen.head1, seen.bits, expected[i].address, expected[i].head1,
                         expected[i].bits));
      end
      first = last;
    end
  end
endtask

task automatic mem_final_checks();
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned count;

  mem_check_events();
  mem_check_log();
  foreach (mem_expects[k]) begin
    mem_line_t e;

    e = mem_expects[k];
    case (e.key)
      "exp_mem_flags": begin
        mem_read(MemRegMemFlags, data);
        if (data[8*e.field[0]+:8] != e.field[1][7:0])
          fail($sformatf("MEM_FLAGS of domain %0d: 0x%02h, model 0x%02h", e.field[0],
                         data[8*e.field[0]+:8], e.field[1]));
      end
      "exp_done": begin
        if ((u_device.dom_repair_done & e.field[0][3:0]) != e.field[1][3:0])
          fail($sformatf("dom_repair_done 0x%h at the end, model 0x%h under 0x%h",
                         u_device.dom_repair_done, e.field[1], e.field[0]));
      end
      "exp_collar": begin
        if (mem_collar_register(e.field[0], e.field[1]) != e.field[2][40:0])
          fail($sformatf("domain %0d memory %0d: repair register 0x%011h at the end, model 0x%011h",
                         e.field[0], e.field[1], mem_collar_register(e.field[0], e.field[1]),
                         e.field[2]));
      end
      "exp_updates": begin
        if (mem_model_counts(e.field[0], 1'b1) != e.field[1])
          fail($sformatf("domain %0d: %0d repair updates, model %0d", e.field[0],
                         mem_model_counts(e.field[0], 1'b1), e.field[1]));
      end
      "exp_writes": begin
        count = mem_writes[e.field[0]].exists(e.field[1]) ? mem_writes[e.field[0]][e.field[1]] : 0;
        if (count != e.field[2])
          fail($sformatf("domain %0d: %0d WRITEs at 0x%03h on the ring, expected %0d", e.field[0],
                         count, e.field[1], e.field[2]));
      end
      "exp_alarm": begin
        mem_read(RegAlarmStatus, data);
        if ((data & e.field[0][31:0]) != e.field[1][31:0])
          fail($sformatf("ALARM_STATUS 0x%08h, expected 0x%08h under 0x%08h", data, e.field[1],
                         e.field[0]));
        if (e.field[1] != 0 && !u_device.fc_alarm) fail("fc_alarm low with an alarm set");
      end
      "exp_reg": begin
        mem_read(e.field[0][11:0], data);
        if ((data & e.field[1][31:0]) != e.field[2][31:0])
          fail($sformatf("register 0x%03h reads 0x%08h at the end, model 0x%08h under 0x%08h",
                         e.field[0], data, e.field[2], e.field[1]));
      end
      "exp_fuse_early": begin
        if (u_device.u_mem.fuse_early_beats != e.field[0])
          fail($sformatf("%0d beats of the fuse shadow read before it was valid",
                         u_device.u_mem.fuse_early_beats));
      end
      "exp_inject_done": begin
        mem_read(RegInject, data);
        if (data[0]) fail("INJECT.ARM still set: no CRC error was injected");
      end
      "exp_no_software_before_done": begin
        if (mem_apb_before_done != 0)
          fail($sformatf("%0d APB cycles before every domain was repaired", mem_apb_before_done));
      end
      default: ;
    endcase
  end

  if (u_device.u_mem.errors != 0) fail($sformatf("%0d memory model errors", u_device.u_mem.errors));
  for (int d = 0; d < NumDomains; d++) begin
    if (mem_model_counts(d, 1'b0) != 0)
      fail($sformatf("domain %0d: %0d collar model errors", d, mem_model_counts(d, 1'b0)));
    if (u_device.responder_errors[d] != 0)
      fail($sformatf("domain %0d: %0d handshake order errors", d, u_device.responder_errors[d]));
    if (u_device.traffic_errors[d] != 0)
      fail($sformatf("domain %0d: %0d traffic errors", d, u_device.traffic_errors[d]));
  end
  if (u_inrun.errors != 0) fail($sformatf("%0d in-run monitor errors", u_inrun.errors));
  for (int d = 0; d < NumDomains; d++)
    $display("MEASURE domain=%0d reports=%0d log_entries=%0d test_en_cycles=%0d updates=%0d", d,
             u_device.u_fc.count(d), mem_log[d].size(), mem_test_en_cycles(d),
             mem_model_counts(d, 1'b1));
  $display("MEASURE cycles=%0d mem_flags_checked=%0d fuse_beats=%0d", cycle, mem_flags_checked,
           u_device.u_mem.fuse_beats);
  if (mem_flags_each) begin
    count = 0;
    foreach (mem_expects[k]) if (mem_expects[k].key == "exp_mem_session") count++;
    if (mem_flags_checked != count)
      fail($sformatf("MEM_FLAGS read after %0d of %0d memory sessions", mem_flags_checked, count));
  end
endtask

// ==========================================================================
// Sequence of a memory case
// ==========================================================================

task automatic mem_case();
  /*verilator no_inline_task*/
  mem_popper_on = 1'b0;
  fork
    mem_log_reader();
  join_none
  foreach (mem_steps[k]) mem_run_step(mem_steps[k]);
  repeat (200) @(posedge clk);
  inrun_check = 1'b0;
  mem_popper_on = 1'b1;
  repeat (400) @(posedge clk);
  mem_reader_stop = 1'b1;
  wait (mem_reader_done);
  mem_final_checks();
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask
