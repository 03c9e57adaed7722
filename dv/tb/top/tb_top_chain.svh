// ============================================================================
// tb_top_chain.svh
// Failing-chain capture: log drain, flows and checks
// ============================================================================

// ==========================================================================
// Constants
// ==========================================================================

localparam int unsigned ChainMaxSessions = 256;
localparam int unsigned ChainMaxEntries = 4096;
localparam int unsigned ChainMaxTables = 64;
localparam int unsigned ChainMaxPrograms = 4;
localparam int unsigned ChainMaxDescriptors = 256;
localparam int unsigned ChainNoTable = 32'hFF;
localparam int unsigned ChainNone = 32'hFFFF_FFFF;
localparam int unsigned ChainWords = NumChains / 32;
localparam int unsigned ChainBeats = NumChains / 64;
localparam int unsigned ChainEntryBytes = 64;

// Flows
localparam int unsigned ChainPlain = 0;
localparam int unsigned ChainCrcRead = 1;
localparam int unsigned ChainAbort = 2;
localparam int unsigned ChainLogFull = 3;
localparam int unsigned ChainJtag = 4;
localparam int unsigned ChainJtagAbort = 5;
localparam int unsigned ChainReset = 6;

// Session modes
localparam int unsigned ChainComplete = 0;
localparam int unsigned ChainCut = 1;
localparam int unsigned ChainPartial = 2;
localparam int unsigned ChainTester = 3;

// Entry flags
localparam int unsigned ChainSignatureUnknown = 0;
localparam int unsigned ChainFlagClear = 1;

// Register block
localparam logic [11:0] RegChainLog0 = 12'h100;
localparam logic [11:0] RegChainStatus = 12'h140;
localparam int unsigned FailLogChainBit = 28;
localparam int unsigned ChainOverflowBit = 8;
localparam logic [31:0] IntChainOverflow = 32'h0000_0100;
localparam int unsigned RegFailLogDepth = 16;
localparam int unsigned ChainLogDepth = 4;

// Endpoint, word addresses
localparam logic [10:0] EpChainFirst = 11'h070;
localparam logic [10:0] EpCounts0Addr = 11'h032;
localparam logic [10:0] EpBuffersAddr = 11'h035;
localparam int unsigned EpCfg0ChainBit = 23;
localparam int unsigned ChainReadWords = 4;
localparam int unsigned ChainReadsPerEntry = ChainWords / ChainReadWords;
localparam int unsigned EpBufferDepth = 2;

// Timing
localparam int unsigned ChainPollCycles = 8;
localparam int unsigned ChainWaitRun = 4;
localparam int unsigned ChainLongWait = 200;
localparam int unsigned ChainGiveUp = 200000;
localparam int unsigned ChainGateMargin = 20;
localparam int unsigned ChainAbortHold = 200;
localparam int unsigned ChainBeatsAfterAbort = 300;
localparam int unsigned ChainTesterPolls = 400;
localparam logic [31:0] ChainTesterTimeout = 32'h0000_0010;

// ==========================================================================
// Case data
// ==========================================================================

bit          chain_enable = 1'b0;
int unsigned chain_flow = ChainPlain;
int unsigned chain_int_expected = 0;

// Chain tables
int unsigned chain_tables = 0;
int unsigned ct_descriptor[ChainMaxTables];
logic [3:0]  ct_members   [ChainMaxTables];
logic [31:0] ct_base      [ChainMaxTables];
int unsigned ct_entries   [ChainMaxTables];

int unsigned chain_programs = 0;
logic [31:0] cp_base      [ChainMaxPrograms];
int unsigned cp_result    [ChainMaxPrograms];

bit          chain_slverr_enable = 1'b0;
int unsigned chain_slverr_descriptor;
int unsigned chain_slverr_first;
int unsigned chain_slverr_last;
int unsigned chain_slverr_when;
int unsigned chain_slverr_hold;
int unsigned chain_slverr_domain = ChainNone;
logic [31:0] chain_slverr_low;

int unsigned chain_inject_domain;
int unsigned chain_inject_entry;
int unsigned chain_inject_part;

int unsigned chain_abort_kind;
int unsigned chain_abort_domain;
int unsigned chain_abort_point;

bit          chain_xdrive_enable = 1'b0;
int unsigned chain_xdrive_domain;
int unsigned chain_xdrive_pattern;
logic [63:0] chain_xdrive_value;

int unsigned chain_fault_chain_of [int unsigned];
int unsigned chain_fault_flop_of  [int unsigned];

int unsigned chain_reset_kind;
int unsigned chain_reset_domain;
int unsigned chain_reset_entries;
int unsigned chain_reset_cycles;

int unsigned chain_full_off_domain;
int unsigned chain_full_domain;
int unsigned chain_hold_session = ChainNone;

int unsigned chain_stall_domain = ChainNone;
int unsigned chain_stall_min;

// Tester session
int unsigned tester_domain = ChainNone;
logic [31:0] tester_cfg   [3];
int unsigned tester_patterns;
int unsigned tester_windows;
logic [31:0] tester_mask  [ChainWords];
logic [63:0] tester_seed  [$];
logic [31:0] tester_mask_seed[$];
logic [63:0] tester_golden[$];

// Sessions and entries
int unsigned chain_sessions = 0;
int unsigned cs_domain   [ChainMaxSessions];
int unsigned cs_mode     [ChainMaxSessions];
bit          cs_reported [ChainMaxSessions];
string       cs_name     [ChainMaxSessions];
int unsigned cs_entries  [ChainMaxSessions] [$];

int unsigned          chain_entry_count = 0;
int unsigned          ce_domain     [ChainMaxEntries];
int unsigned          ce_window     [ChainMaxEntries];
int unsigned          ce_last       [ChainMaxEntries];
logic [63:0]          ce_signature  [ChainMaxEntries];
int unsigned          ce_flags      [ChainMaxEntries];
bit                   ce_has_vector [ChainMaxEntries];
logic [NumChains-1:0] ce_vector     [ChainMaxEntries];
bit                   ce_has_raw    [ChainMaxEntries];
logic [NumChains-1:0] ce_raw        [ChainMaxEntries];

// Tester entries
int unsigned chain_tester_session = ChainNone;
int unsigned chain_tester_entries = 0;
bit          chain_last_tester = 1'b0;

function automatic void chain_note_session(input logic [63:0] field[NumFields], input string label,
                                           input bit reported);
  int unsigned k;

  if (!chain_enable) return;
  k = chain_sessions;
  chain_sessions++;
  cs_domain[k]   = field[1];
  cs_mode[k]     = ChainComplete;
  cs_reported[k] = reported;
  cs_name[k]     = label;
endfunction

function automatic void chain_add_entry(input int unsigned k, input logic [63:0] field[NumFields]);
  int unsigned e;

  e = chain_entry_count;
  chain_entry_count++;
  ce_domain[e]     = field[0];
  ce_window[e]     = field[1];
  ce_last[e]       = field[2];
  ce_signature[e]  = {field[4][31:0], field[3][31:0]};
  ce_flags[e]      = field[5];
  ce_has_vector[e] = 1'b0;
  ce_vector[e]     = '0;
  ce_has_raw[e]    = 1'b0;
  ce_raw[e]        = '0;
  cs_entries[k].push_back(e);
endfunction

function automatic void chain_note_entry(input logic [63:0] field[NumFields]);
  if (!chain_enable) return;
  chain_last_tester = 1'b0;
  if (chain_sessions == 0 || cs_domain[chain_sessions-1] != field[0]) begin
    $display("chain: faillog line of domain %0d not behind a session line of its domain",
             field[0]);
    errors++;
    return;
  end
  chain_add_entry(chain_sessions - 1, field);
endfunction

function automatic int unsigned chain_last_entry();
  int unsigned k;

  k = chain_last_tester ? chain_tester_session : chain_sessions - 1;
  if (k == ChainNone || k >= chain_sessions || cs_entries[k].size() == 0) return ChainNone;
  return cs_entries[k][cs_entries[k].size()-1];
endfunction

function automatic bit chain_setting(input string key, input logic [63:0] field[NumFields]);
  case (key)
    "chain_table": begin
      ct_descriptor[chain_tables] = field[0];
      ct_members[chain_tables]    = field[1][3:0];
      ct_base[chain_tables]       = field[2][31:0];
      ct_entries[chain_tables]    = field[3];
      chain_tables++;
    end
    "chain_program": begin
      cp_base[field[0]] = field[1][31:0];
      cp_result[field[0]] = field[2];
      if (field[0] + 1 > chain_programs) chain_programs = field[0] + 1;
    end
    "chain_slverr": begin
      chain_slverr_enable     = 1'b1;
      chain_slverr_descriptor = field[0];
      chain_slverr_first      = field[1];
      chain_slverr_last       = field[2];
      chain_slverr_when       = field[3];
      chain_slverr_hold       = field[4];
    end
    "chain_inject": begin
      chain_flow          = ChainCrcRead;
      chain_inject_domain = field[0];
      chain_inject_entry  = field[1];
      chain_inject_part   = field[2];
    end
    "chain_abort": begin
      chain_abort_kind   = field[0];
      chain_abort_domain = field[1];
      chain_abort_point  = field[2];
      if (field[2] == 2) chain_flow = ChainJtagAbort;
      else chain_flow = ChainAbort;
    end
    "chain_xdrive": begin
      chain_xdrive_enable  = 1'b1;
      chain_xdrive_domain  = field[0];
      chain_xdrive_pattern = field[1];
      chain_xdrive_value   = field[2];
    end
    "chain_plant_fault": begin
      chain_fault_chain_of[field[0]*65536+field[1]] = field[2];
      chain_fault_flop_of[field[0]*65536+field[1]]  = field[3];
    end
    "chain_reset": begin
      chain_flow          = ChainReset;
      chain_reset_kind    = field[0];
      chain_reset_domain  = field[1];
      chain_reset_entries = field[2];
      chain_reset_cycles  = field[3];
    end
    "chain_log_full": begin
      chain_flow            = ChainLogFull;
      chain_full_off_domain = field[0];
      chain_full_domain     = field[1];
    end
    "chain_log_hold": chain_hold_session = field[0];
    "chain_stalls": begin
      chain_stall_domain = field[0];
      chain_stall_min    = field[1];
    end
    "tester_cfg": begin
      tester_domain = field[0];
      for (int k = 0; k < 3; k++) tester_cfg[k] = field[k+1][31:0];
      tester_patterns = field[4];
      tester_windows  = field[5];
      if (chain_flow == ChainPlain) chain_flow = ChainJtag;
    end
    "tester_mask": tester_mask[field[1]] = field[2][31:0];
    "tester_seed": begin
      tester_seed.push_back(field[2]);
      tester_mask_seed.push_back(field[3][31:0]);
    end
    "tester_golden": tester_golden.push_back(field[2]);
    default: return 1'b0;
  endcase
  chain_enable = 1'b1;
  return 1'b1;
endfunction

function automatic bit chain_expectation(input string key, input logic [63:0] field[NumFields],
                                         input string label);
  int unsigned e;

  case (key)
    "session_cut": chain_note_session(field, label, 1'b0);
    "chain_mode": if (chain_sessions != 0) cs_mode[chain_sessions-1] = field[0];
    "chain_int": chain_int_expected = field[0];
    "tester_fail": begin
      if (chain_tester_session == ChainNone) begin
        chain_tester_session = chain_sessions;
        chain_sessions++;
        cs_domain[chain_tester_session]   = field[0];
        cs_mode[chain_tester_session]     = ChainTester;
        cs_reported[chain_tester_session] = 1'b0;
        cs_name[chain_tester_session]     = "tester";
      end
      chain_add_entry(chain_tester_session, field);
      chain_tester_entries++;
      chain_last_tester = 1'b1;
    end
    "chainvec", "chainraw": begin
      e = chain_last_entry();
      if (e == ChainNone || field[1] > 1) begin
        $display("chain: %s line %0d without its entry line before it", key, field[0]);
        errors++;
        return 1'b1;
      end
      for (int w = 0; w < 4; w++) begin
        if (key == "chainvec") ce_vector[e][256*field[1]+64*w+:64] = field[2+w];
        else ce_raw[e][256*field[1]+64*w+:64] = field[2+w];
      end
      if (key == "chainvec") ce_has_vector[e] = 1'b1;
      else ce_has_raw[e] = 1'b1;
    end
    default: return 1'b0;
  endcase
  chain_enable = 1'b1;
  return 1'b1;
endfunction

function automatic bit chain_drains_log();
  return chain_enable;
endfunction

// A chain case measures its link loads in the first session of each domain,
// the one with capture on
function automatic bit chain_load_session(input int unsigned d);
  return !chain_enable || session_index[d] == 1;
endfunction

function automatic int unsigned chain_find(input int unsigned k, input int unsigned window);
  for (int n = 0; n < cs_entries[k].size(); n++)
    if (ce_window[cs_entries[k][n]] == window) return cs_entries[k][n];
  return ChainNone;
endfunction

function automatic bit chain_expect_flag(input int unsigned e);
  return ce_has_vector[e];
endfunction

function automatic string chain_bits(input logic [NumChains-1:0] value);
  string       text;
  int unsigned shown;

  text  = "";
  shown = 0;
  for (int c = 0; c < NumChains; c++) begin
    if (value[c]) begin
      if (shown == 6) return {text, " ..."};
      text = shown == 0 ? $sformatf("%0d", c) : $sformatf("%s %0d", text, c);
      shown++;
    end
  end
  return shown == 0 ? "none" : text;
endfunction

// Chain plant faults
function automatic void chain_begin_session(input int unsigned d, input int unsigned index);
  int unsigned key;

  key = d * 65536 + index;
  u_device.chain_fault_enable[d] = chain_fault_chain_of.exists(key);
  if (chain_fault_chain_of.exists(key)) begin
    u_device.chain_fault_chain[d] = chain_fault_chain_of[key];
    u_device.chain_fault_flop[d]  = chain_fault_flop_of[key];
  end
endfunction

// The X-prone chains of the domain's first session see a known value in one
// pattern and zero elsewhere, so the model knows every parity
function automatic bit chain_x_drives(input int unsigned d);
  return chain_xdrive_enable && d == chain_xdrive_domain && u_device.dom_iso_req[d] &&
      session_index[d] == 1;
endfunction

function automatic logic [NumRandom-1:0] chain_x_value(input int unsigned d);
  if (gen_domain_patterns(d) == chain_xdrive_pattern) return NumRandom'(chain_xdrive_value);
  return '0;
endfunction

// ==========================================================================
// Drain state
// ==========================================================================

int unsigned cd_order      [NumDomains] [$];
int unsigned cd_position   [NumDomains];
int unsigned cd_next       [ChainMaxSessions];
int unsigned cd_read       [ChainMaxSessions];
int unsigned cd_dropped    [ChainMaxSessions];
bit          cd_closed     [ChainMaxSessions];
int unsigned cd_seen_entry [ChainMaxSessions] [$];
bit          cd_seen_flag  [ChainMaxSessions] [$];

bit          chain_hold = 1'b1;
bit          chain_busy = 1'b0;
bit          chain_running = 1'b0;
longint      chain_empty_cycle = -1;
bit          chain_check_zero = 1'b0;
int unsigned chain_logged;
int unsigned chain_flagged;
int unsigned chain_overflow_seen;
int unsigned chain_status_errors;

task automatic chain_read(input logic [11:0] address, output logic [31:0] data);
  /*verilator no_inline_task*/
  logic slverr;

  u_device.u_apb.transfer(1'b0, address, 32'h0, data, slverr);
  if (slverr) fail($sformatf("chain: APB read of 0x%03h answered PSLVERR", address));
endtask

task automatic chain_write(input logic [11:0] address, input logic [31:0] data);
  /*verilator no_inline_task*/
  logic [31:0] unused;
  logic        slverr;

  u_device.u_apb.transfer(1'b1, address, data, unused, slverr);
  if (slverr) fail($sformatf("chain: APB write of 0x%03h answered PSLVERR", address));
endtask

function automatic int unsigned chain_current(input int unsigned d);
  int unsigned k;

  while (cd_position[d] < cd_order[d].size()) begin
    k = cd_order[d][cd_position[d]];
    if (!cd_closed[k] && cd_next[k] < cs_entries[k].size()) return k;
    cd_position[d]++;
  end
  return ChainNone;
endfunction

task automatic chain_mismatch(input int unsigned k, input string what);
  /*verilator no_inline_task*/
  $display("chain mismatch: session %0d domain %0d %s: %s", k, cs_domain[k], cs_name[k], what);
  fail($sformatf("chain: session %0d domain %0d: %s", k, cs_domain[k], what));
endtask

// Head words and flag
task automatic chain_compare_head(input int unsigned k, input int unsigned e,
                                  input logic [31:0] word[4], input bit flag,
                                  input bit expected_flag, input string where);
  /*verilator no_inline_task*/
  if (word[0][15:0] != ce_window[e][15:0] || word[1][15:0] != ce_last[e][15:0] ||
      (!ce_flags[e][ChainSignatureUnknown] && {word[3], word[2]} != ce_signature[e]))
    chain_mismatch(k, $sformatf(
                   "%s window %0d last %0d signature %016h, model window %0d last %0d %016h",
                   where,
                   word[0][15:0],
                   word[1][15:0],
                   {word[3], word[2]},
                   ce_window[e],
                   ce_last[e],
                   ce_signature[e]
                   ));

  if (flag != expected_flag)
    chain_mismatch(k, $sformatf("%s window %0d: CHAIN %0b, model %0b", where, ce_window[e], flag,
                                expected_flag));
endtask

task automatic chain_compare_vector(input int unsigned k, input int unsigned e, input bit flag,
                                    input logic [NumChains-1:0] vector);
  /*verilator no_inline_task*/
  if (flag && vector != ce_vector[e])
    chain_mismatch(k, $sformatf("window %0d: vector chains %s, model chains %s", ce_window[e],
                                chain_bits(vector), chain_bits(ce_vector[e])));
  else if (!flag && vector != '0)
    chain_mismatch(k, $sformatf("window %0d: CHAIN clear, CHAIN_LOG shows chains %s",
                                ce_window[e], chain_bits(vector)));
endtask

// Entry attribution
task automatic chain_take(input logic [31:0] word[4], input bit flag, output int unsigned k,
                          output int unsigned e);
  /*verilator no_inline_task*/
  int unsigned d;
  int unsigned position;

  d = word[0][25:24];
  k = chain_current(d);
  e = ChainNone;
  chain_logged++;
  if (flag) chain_flagged++;
  if (k == ChainNone) begin
    fail($sformatf("chain: fail log entry of domain %0d window %0d after its last session", d,
                   word[0][15:0]));
    return;
  end
  cd_read[k]++;

  // A partial log skips the entries that found it full
  position = cd_next[k];
  if (cs_mode[k] == ChainPartial) begin
    while (position < cs_entries[k].size() &&
           ce_window[cs_entries[k][position]] != word[0][15:0])
      position++;
    if (position == cs_entries[k].size()) begin
      chain_mismatch(k, $sformatf("entry window %0d is not among the model's failing windows %s",
                                  word[0][15:0], "left in the session"));
      return;
    end
    cd_dropped[k] += position - cd_next[k];
  end
  e = cs_entries[k][position];
  cd_next[k] = position + 1;
  cd_seen_entry[k].push_back(position);
  cd_seen_flag[k].push_back(flag);

  // In a partial log the flag records whether the chain log had room
  chain_compare_head(k, e, word, flag,
                     cs_mode[k] == ChainPartial && chain_expect_flag(e) ? flag :
                     chain_expect_flag(e), "entry");
endtask

// Software drain
task automatic chain_read_entry(output bit taken);
  /*verilator no_inline_task*/
  logic        [      31:0] word    [4];
  logic        [      31:0] data;
  logic        [      31:0] status;
  logic [NumChains-1:0]     vector;
  longint                   start;
  bit                       flag;
  int unsigned              k;
  int unsigned              e;

  start = cycle;
  chain_read(RegFailLog0, word[0]);
  taken = word[0][31];
  if (!taken) begin
    chain_empty_cycle = start;
    return;
  end
  chain_read(RegFailLog1, word[1]);
  chain_read(RegFailLog2, word[2]);
  chain_read(RegFailLog3, word[3]);
  if (word[0][30] && chain_flow != ChainLogFull)
    fail($sformatf("chain: fail log OVERFLOW set at domain %0d window %0d", word[0][25:24],
                   word[0][15:0]));
  flag = word[0][FailLogChainBit];

  chain_take(word, flag, k, e);

  // CHAIN_LOG reads zero for an entry without a vector, checked in the flows
  // that log such entries from chain sessions
  if (flag || chain_check_zero) begin
    for (int i = 0; i < ChainWords; i++) begin
      chain_read(RegChainLog0 + 12'(4 * i), data);
      vector[32*i+:32] = data;
    end
    if (e != ChainNone) chain_compare_vector(k, e, flag, vector);
  end

  chain_read(RegChainStatus, status);
  if (status[ChainOverflowBit]) chain_overflow_seen++;
  if (status[2:0] > ChainLogDepth || (flag && status[2:0] == 0) || status[31:9] != 0 ||
      status[7:3] != 0) begin
    chain_status_errors++;
    fail($sformatf("chain: CHAIN_STATUS 0x%08h with the head entry CHAIN %0b, LEVEL %0d", status,
                   flag, word[1][20:16]));
  end
endtask

task automatic chain_drain_step(output bit taken);
  /*verilator no_inline_task*/
  chain_read_entry(taken);
  if (taken) chain_write(RegFailPop, 32'h1);
endtask

initial begin
  bit taken;

  wait (u_device.plants_loaded);
  if (chain_enable) begin
    chain_prepare();
    chain_running = 1'b1;
    wait (por_n === 1'b0);
    forever begin
      wait (!chain_hold && rst_n && por_n);
      chain_busy = 1'b1;
      chain_drain_step(taken);
      chain_busy = 1'b0;
      if (!taken) repeat (ChainPollCycles) @(posedge clk);
    end
  end
end

task automatic chain_pause();
  /*verilator no_inline_task*/
  chain_hold = 1'b1;
  wait (!chain_busy);
endtask

// Once the log has been read empty, every entry of the sessions reported so
// far has been seen
task automatic chain_close();
  /*verilator no_inline_task*/
  longint      start;
  int unsigned reported;
  int unsigned k;

  start = cycle;
  chain_hold = 1'b0;
  wait (chain_empty_cycle >= start);
  for (int d = 0; d < NumDomains; d++) begin
    reported = u_device.u_fc.count(d);
    for (int n = 0; n < cd_order[d].size(); n++) begin
      k = cd_order[d][n];
      if (!cs_reported[k]) continue;
      if (reported == 0) break;
      reported--;
      if (cd_closed[k]) continue;
      if (cs_mode[k] == ChainComplete && cd_next[k] != cs_entries[k].size())
        chain_mismatch(k, $sformatf(
                       "%0d of %0d entries logged, next missing window %0d",
                       cd_next[k],
                       cs_entries[k].size(),
                       ce_window[cs_entries[k][cd_next[k]]]
                       ));
      cd_closed[k] = 1'b1;
    end
  end
endtask

// Rerun after a reset
task automatic chain_restart();
  /*verilator no_inline_task*/
  for (int k = 0; k < chain_sessions; k++) begin
    if (cs_mode[k] == ChainTester) continue;
    cd_next[k]   = 0;
    cd_closed[k] = 1'b0;
    cs_mode[k]   = ChainComplete;
    cd_seen_entry[k].delete();
    cd_seen_flag[k].delete();
  end
  for (int d = 0; d < NumDomains; d++) cd_position[d] = 0;
endtask

// ==========================================================================
// Setup
// ==========================================================================

task automatic chain_prepare();
  /*verilator no_inline_task*/
  int unsigned t;
  int unsigned e;

  for (int k = 0; k < chain_sessions; k++) begin
    cd_next[k] = 0;
    cd_read[k] = 0;
    cd_dropped[k] = 0;
    cd_closed[k] = 1'b0;
    if (cs_mode[k] != ChainTester) cd_order[cs_domain[k]].push_back(k);
  end
  for (int d = 0; d < NumDomains; d++) cd_position[d] = 0;
  if (chain_programs == 0) begin
    chain_programs = 1;
    cp_base[0] = program_base;
    cp_result[0] = 0;
  end

  // The LOS monitor follows only the sessions that the case names, so LOS
  // descriptors without those lines would leave its checks unrun
  if (chain_los_descriptors() != 0 && los_length_of.num() == 0)
    fail($sformatf("chain: %0d LOS descriptors and no los_session line, the LOS checks cannot run",
                   chain_los_descriptors()));

  // The entries with the error are those of the table's members in its range
  if (chain_slverr_enable) begin
    t = chain_table_of(chain_slverr_descriptor);
    if (t == ChainNone) begin
      fail($sformatf("chain: SLVERR on descriptor %0d, which has no chain table",
                     chain_slverr_descriptor));
    end else begin
      for (e = 0; e < chain_entry_count; e++) begin
        if (!chain_slverr_entry(e)) continue;
        if (chain_slverr_domain == ChainNone) chain_slverr_domain = ce_domain[e];
        if (chain_expect_flag(e))
          fail($sformatf("chain: the model logs window %0d of domain %0d with a vector %s",
                         ce_window[e], ce_domain[e], "although its table read has an error"));
      end
      if (chain_slverr_domain == ChainNone)
        fail($sformatf("chain: no entry of descriptor %0d lies in its SLVERR range",
                       chain_slverr_descriptor));
      chain_slverr_low = (ct_base[t] & 32'hFFFF_FFC0) + 32'(ChainEntryBytes * chain_slverr_first);
      u_device.u_mem.slverr_enable = 1'b1;
      u_device.u_mem.slverr_low    = chain_slverr_low;
      u_device.u_mem.slverr_high   = (ct_base[t] & 32'hFFFF_FFC0) +
          32'(ChainEntryBytes * (chain_slverr_last + 1)) - 1;
      if (chain_slverr_when == 1) chain_gate(chain_slverr_low, u_device.u_mem.slverr_high);
    end
  end
  chain_check_zero = chain_slverr_enable || chain_flow == ChainLogFull;

  // Sessions that an abort or a reset cuts log a prefix of their entries,
  // and in a full log the bench's pops decide which entries are kept
  for (int k = 0; k < chain_sessions; k++) begin
    if (cs_mode[k] == ChainTester) continue;
    if (chain_flow == ChainLogFull) cs_mode[k] = ChainPartial;
    if (chain_flow == ChainAbort && k == chain_session_of(chain_abort_domain)) cs_mode[k] = ChainCut;
    if (chain_flow == ChainReset && (chain_reset_kind == 1 || chain_reset_kind == 2 ||
                                     (chain_reset_kind == 4 &&
                                      k == chain_session_of(chain_reset_domain))))
      cs_mode[k] = ChainCut;
  end
endtask

// LOS descriptors
function automatic int unsigned chain_los_descriptors();
  logic [63:0] word0;
  int unsigned count;
  int unsigned index;

  count = 0;
  for (int p = 0; p < chain_programs; p++) begin
    index = cp_base[p] >> 3;
    for (int n = 0; n < ChainMaxDescriptors; n++) begin
      word0 = u_device.u_mem.mem[(index+8*n)%u_device.u_mem.MemWords];
      if (word0[46]) count++;
      if (word0[7]) break;
    end
  end
  return count;
endfunction

// Descriptors that share seeds and goldens share their chain table, which is
// counted under its first line with the members of all its lines
function automatic int unsigned chain_table_first(input int unsigned t);
  for (int n = 0; n < t; n++) if (ct_base[n] == ct_base[t]) return n;
  return t;
endfunction

function automatic logic [3:0] chain_table_members(input int unsigned t);
  logic [3:0] members;

  members = '0;
  for (int n = 0; n < chain_tables; n++) if (ct_base[n] == ct_base[t]) members |= ct_members[n];
  return members;
endfunction

function automatic int unsigned chain_table_of(input int unsigned descriptor);
  for (int t = 0; t < chain_tables; t++) if (ct_descriptor[t] == descriptor) return t;
  return ChainNone;
endfunction

// SLVERR entries
function automatic bit chain_slverr_entry(input int unsigned e);
  int unsigned t;

  if (!chain_slverr_enable) return 1'b0;
  t = chain_table_of(chain_slverr_descriptor);
  return t != ChainNone && chain_table_members(t)[ce_domain[e]] && !ce_has_vector[e] &&
      ce_window[e] >= chain_slverr_first && ce_window[e] <= chain_slverr_last;
endfunction

task automatic chain_gate(input logic [31:0] low, input logic [31:0] high);
  u_device.u_mem.gate_enable  = 1'b1;
  u_device.u_mem.gate_low     = low;
  u_device.u_mem.gate_high    = high;
  u_device.u_mem.gate_credits = 0;
endtask

// Gate credit
task automatic chain_gate_open();
  /*verilator no_inline_task*/
  @(negedge clk);
  u_device.u_mem.gate_credits++;
endtask

// ==========================================================================
// Ring and memory monitors
// ==========================================================================

// Chain READs per domain
int unsigned chain_reads        [NumDomains];
int unsigned chain_head_reads_at[NumDomains];
int unsigned chain_removes      [NumDomains];
longint      chain_start_cycle  [NumDomains];
bit          chain_read_open    [NumDomains];
int unsigned chain_read_errors;

// Single-word reads of the tester are not the scheduler's drain
bit          chain_tester_active = 1'b0;

// Corrupted requests
typedef struct {
  int unsigned dst;
  logic [3:0]  op;
  logic [10:0] addr;
  longint      when;
} chain_bad_packet_t;

chain_bad_packet_t chain_bad_packets[$];
int unsigned       chain_resends;
int unsigned       chain_resends_elsewhere;
bit                chain_resend_due [NumDomains];
logic [10:0]       chain_resend_addr[NumDomains];
pkt_hdr_t          chain_tx_header;
logic [15:0]       chain_tx_crc;
bit                chain_tx_open;

always @(posedge clk) begin
  pkt_hdr_t   header;
  ring_flit_t flit;

  if (!por_n || !u_device.u_dut.ctrl_rst_n) begin
    for (int d = 0; d < NumDomains; d++) chain_read_open[d] = 1'b0;
    chain_tx_open = 1'b0;
  end else if (chain_enable) begin
    flit = link_flit[0];
    if (flit.valid && flit.sop) begin
      header = pkt_hdr_t'(flit.data);
      chain_tx_header = header;
      chain_tx_crc = crc16_step(CrcInit, flit.data, RingW);
      chain_tx_open = 1'b1;
      if (header.dst < NumDomains && header.op == OP_READ && header.addr >= EpChainFirst &&
          header.addr < EpChainFirst + 11'(ChainWords) && !chain_tester_active) begin
        chain_reads[header.dst]++;
        chain_read_open[header.dst] = 1'b1;
        if (header.len != ChainReadWords || header.addr[1:0] != 2'b00) begin
          chain_read_errors++;
          fail($sformatf("chain: READ of %0d words at 0x%03h to endpoint %0d", header.len,
                         header.addr, header.dst));
        end
      end
      if (header.dst < NumDomains && header.op == OP_WRITE && header.addr == EpFailRemove)
        chain_removes[header.dst]++;
      // The READ after a corrupted one must be its resend
      if (header.dst < NumDomains && header.op == OP_READ && chain_resend_due[header.dst]) begin
        if (header.addr == chain_resend_addr[header.dst]) chain_resends++;
        else chain_resends_elsewhere++;
        chain_resend_due[header.dst] = 1'b0;
      end
      if (header.dst < NumDomains && header.op == OP_READ && header.addr == EpFailHead)
        chain_head_reads_at[header.dst] = chain_reads[header.dst] + 1;
      if (header.dst < NumDomains && header.op == OP_WRITE && header.addr == EpCtrl)
        chain_start_cycle[header.dst] = cycle;
    end else if (flit.valid && chain_tx_open) begin
      if (flit.eop) begin
        if (crc16_step(chain_tx_crc, flit.data, CrcW) != flit.data[CrcW-1:0] &&
            chain_tx_header.dst < NumDomains) begin
          chain_resend_due[chain_tx_header.dst]  = chain_tx_header.op == OP_READ;
          chain_resend_addr[chain_tx_header.dst] = chain_tx_header.addr;
          chain_bad_packets.push_back('{
              dst: chain_tx_header.dst,
              op: chain_tx_header.op,
              addr: chain_tx_header.addr,
              when: cycle
          });
        end
        chain_tx_open = 1'b0;
      end else begin
        chain_tx_crc = crc16_step(chain_tx_crc, flit.data, RingW);
      end
    end

    flit = link_flit[NumLinks-1];
    if (flit.valid && flit.sop) begin
      header = pkt_hdr_t'(flit.data);
      if (header.op == OP_RDATA && header.src < NumDomains) chain_read_open[header.src] = 1'b0;
    end
  end
end

// Table reads and error beats
int unsigned chain_table_reads [int unsigned];
int unsigned chain_burst_errors;
bit          chain_error_seen;
bit          chain_error_isolated;
longint      chain_release_cycle [NumDomains];
logic [NumDomains-1:0] chain_iso_q;

always @(posedge clk) begin
  logic [31:0] base;
  int unsigned window;

  chain_iso_q <= u_device.dom_iso_req;
  for (int d = 0; d < NumDomains; d++)
    if (chain_iso_q[d] && !u_device.dom_iso_req[d]) chain_release_cycle[d] = cycle;
  if (chain_enable && por_n && u_device.axi_arvalid && u_device.axi_arready) begin
    for (int t = 0; t < chain_tables; t++) begin
      base = ct_base[t] & 32'hFFFF_FFC0;
      if (chain_table_first(t) == t && u_device.axi_araddr >= base &&
          u_device.axi_araddr < base + 32'(ChainEntryBytes * ct_entries[t])) begin
        window = (u_device.axi_araddr - base) / ChainEntryBytes;
        if (chain_table_reads.exists(t * 65536 + window)) chain_table_reads[t*65536+window]++;
        else chain_table_reads[t*65536+window] = 1;
        if (u_device.axi_araddr[5:0] != 6'd0 || u_device.axi_arlen != 8'd7) begin
          chain_burst_errors++;
          fail($sformatf("chain: table %0d read at 0x%08h of %0d beats", t, u_device.axi_araddr,
                         u_device.axi_arlen + 1));
        end
      end
    end
  end
  if (chain_slverr_enable && chain_slverr_domain != ChainNone && !chain_error_seen &&
      u_device.axi_rvalid && u_device.axi_rready && u_device.axi_rresp != 2'b00) begin
    chain_error_seen = 1'b1;
    chain_error_isolated = u_device.dom_iso_req[chain_slverr_domain];
    $display("chain: first error beat at cycle %0d, domain %0d %s", cycle, chain_slverr_domain,
             chain_error_isolated ? "isolated" : "released");
  end
end

// Sequencer waits
int unsigned chain_wait_run [NumDomains];

always @(posedge clk) begin
  for (int d = 0; d < NumDomains; d++) begin
    if (u_device.dom_iso_req[d] && !u_device.dom_clk_en[d] && u_device.dom_scan_en[d])
      chain_wait_run[d]++;
    else chain_wait_run[d] = 0;
  end
end

// Arrivals and pops
int unsigned chain_arrivals;
longint      chain_arrival_cycle;
bit          chain_arrival_flag;
longint      chain_pop_cycle;
bit          chain_pop_hit;

`ifndef JLB_GATE_LEVEL
always @(posedge clk) begin
  if (por_n && u_device.u_dut.u_sched.sched_regs_fail_valid_p) begin
    chain_arrivals++;
    chain_arrival_cycle = cycle;
    chain_arrival_flag  = u_device.u_dut.u_sched.sched_regs_fail.chain;
  end
  if (por_n && u_device.apb_psel && u_device.apb_penable && u_device.apb_pwrite &&
      u_device.apb_paddr == RegFailPop) begin
    chain_pop_cycle = cycle;
    if (u_device.u_dut.u_sched.sched_regs_fail_valid_p) chain_pop_hit = 1'b1;
  end
end
`endif

// ==========================================================================
// Stimulus of the plain flows
// ==========================================================================

task automatic chain_stimulus();
  /*verilator no_inline_task*/
  int unsigned d;

  chain_hold = 1'b0;
  if (chain_slverr_enable && chain_slverr_when == 1) begin
    d = chain_slverr_domain;
    // Polled, because the coverage build does not wake a wait on a function call
    while (u_device.u_mem.gate_pending() == 0) @(posedge clk);
    wait (!u_device.dom_iso_req[d]);
    repeat (chain_slverr_hold) @(posedge clk);
    $display("chain: table entry with the error released at cycle %0d, %0d after domain %0d %s",
             cycle, cycle - chain_release_cycle[d], d, "was released");
    chain_gate_open();
  end
  // The next READ to the domain is the chain READ to be corrupted: READs to
  // one destination go one at a time, and the head READ comes before part 0
  if (chain_flow == ChainCrcRead) begin
    d = chain_inject_domain;
    if (chain_inject_part == 0)
      wait (chain_head_reads_at[d] == ChainReadsPerEntry * chain_inject_entry + 1);
    else wait (chain_reads[d] >= ChainReadsPerEntry * chain_inject_entry + chain_inject_part);
    u_device.u_apb.write(RegInject, 32'h1 | (32'(OP_READ) << 4) | (d << 8));
    $display("chain: INJECT armed for a READ to endpoint %0d at cycle %0d", d, cycle);
  end
  if (chain_hold_session != ChainNone) begin
    chain_hold = 1'b1;
    d = cs_domain[chain_hold_session];
    wait (u_device.u_fc.count(d) > chain_reported_before(chain_hold_session));
    $display("chain: log drained from cycle %0d, after the report of session %0d", cycle,
             chain_hold_session);
    chain_hold = 1'b0;
  end
endtask

// Reports ahead of a session
function automatic int unsigned chain_reported_before(input int unsigned k);
  int unsigned count;

  count = 0;
  for (int n = 0; n < k; n++) if (cs_domain[n] == cs_domain[k] && cs_reported[n]) count++;
  return count;
endfunction

// ==========================================================================
// Checks at the end
// ==========================================================================

// Drained entries
function automatic bit chain_drained(input int unsigned e);
  return ce_has_vector[e] || chain_slverr_entry(e);
endfunction

// Every table read is at a failing window of a member, and while every
// session logs all of its entries the number of reads is known exactly
task automatic chain_check_tables();
  /*verilator no_inline_task*/
  int unsigned expected;
  int unsigned total;
  int unsigned t;
  int unsigned window;
  bit          exact;
  bit          found;

  exact = chain_flow == ChainPlain || chain_flow == ChainCrcRead || chain_flow == ChainJtag;
  expected = 0;
  for (int k = 0; k < chain_sessions; k++) begin
    if (cs_mode[k] == ChainTester) continue;
    if (cs_mode[k] != ChainComplete) exact = 1'b0;
    for (int n = 0; n < cs_entries[k].size(); n++)
      if (chain_drained(cs_entries[k][n])) expected++;
  end
  total = 0;
  foreach (chain_table_reads[key]) begin
    total += chain_table_reads[key];
    t = key / 65536;
    window = key % 65536;
    found = 1'b0;
    for (int e = 0; e < chain_entry_count && !found; e++)
      found = chain_table_members(t)[ce_domain[e]] && ce_window[e] == window && chain_drained(e) &&
          (chain_tester_session == ChainNone || !chain_tester_entry(e));
    if (!found)
      fail($sformatf("chain: table of descriptor %0d read at entry %0d, %s", ct_descriptor[t],
                     window, "which no member drains"));
  end
  $display("MEASURE chain_table_reads=%0d drained_entries=%0d exact=%0b", total, expected, exact);
  if (exact && total != expected)
    fail($sformatf("chain: %0d chain table reads, %0d entries drain one", total, expected));
endtask

function automatic bit chain_tester_entry(input int unsigned e);
  for (int n = 0; n < cs_entries[chain_tester_session].size(); n++)
    if (cs_entries[chain_tester_session][n] == e) return 1'b1;
  return 1'b0;
endfunction

task automatic chain_check_reads();
  /*verilator no_inline_task*/
  int unsigned expected;
  bit          exact;

  for (int d = 0; d < NumDomains; d++) begin
    expected = 0;
    exact = chain_flow == ChainPlain || chain_flow == ChainJtag;
    for (int k = 0; k < chain_sessions; k++) begin
      if (cs_domain[k] != d || cs_mode[k] == ChainTester) continue;
      if (cs_mode[k] != ChainComplete) exact = 1'b0;
      for (int n = 0; n < cs_entries[k].size(); n++)
        if (chain_drained(cs_entries[k][n])) expected += ChainReadsPerEntry;
    end
    $display("MEASURE chain domain=%0d chain_reads=%0d expected=%0d removes=%0d", d,
             chain_reads[d], expected, chain_removes[d]);
    if (exact && chain_reads[d] != expected)
      fail($sformatf("chain: %0d chain READs to endpoint %0d, %0d expected", chain_reads[d], d,
                     expected));
  end
endtask

task automatic chain_check_errors();
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned reads;
  int unsigned t;

  if (!chain_slverr_enable) return;
  t = chain_table_first(chain_table_of(chain_slverr_descriptor));
  reads = 0;
  for (int w = chain_slverr_first; w <= chain_slverr_last; w++)
    if (chain_table_reads.exists(t * 65536 + w)) reads += chain_table_reads[t*65536+w];
  chain_read(RegAxiErrors, data);
  $display("MEASURE chain_error_beats=%0d entry_reads=%0d axi_errors=0x%08h", u_device.u_mem
           .error_beats, reads, data);
  if (reads == 0) fail("chain: no table entry with the error was read");
  if (u_device.u_mem.error_beats != ChainBeats * reads)
    fail($sformatf("chain: %0d error beats for %0d reads of the entries", u_device.u_mem
                   .error_beats, reads));
  if (data[15:0] != 16'(u_device.u_mem.error_beats))
    fail($sformatf("chain: AXI_ERRORS 0x%08h after %0d error beats", data,
                   u_device.u_mem.error_beats));
  if (!chain_error_seen) fail("chain: no error beat reached the bench");
  else if (chain_slverr_when == 0 && !chain_error_isolated)
    fail("chain: the error beat came after the session had released its domain");
  else if (chain_slverr_when == 1 && chain_error_isolated)
    fail("chain: the error beat came while the domain was isolated, not after ENDED");
endtask

task automatic chain_check_injection();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [10:0] target;
  int unsigned d;

  if (chain_flow != ChainCrcRead) return;
  d = chain_inject_domain;
  target = EpChainFirst + 11'(ChainReadWords * chain_inject_part);
  chain_read(RegInject, data);
  if (data[0]) fail("chain: INJECT.ARM still set, no READ was corrupted");
  chain_read(RegLinkErrors, data);
  if (data != '0) fail($sformatf("chain: LINK_ERRORS 0x%08h after one CRC error", data));
  $display("MEASURE chain bad_crc_packets=%0d resent_chain_reads=%0d", chain_bad_packets.size(),
           chain_resends);
  if (chain_bad_packets.size() != 1) begin
    fail($sformatf("chain: %0d requests with a bad CRC, one injected", chain_bad_packets.size()));
  end else begin
    chain_bad_packet_t bad;

    bad = chain_bad_packets[0];
    $display("chain: corrupted request to endpoint %0d, op %0d at 0x%03h, cycle %0d", bad.dst,
             bad.op, bad.addr, bad.when);
    if (bad.dst != d || bad.op != OP_READ || bad.addr != target)
      fail($sformatf("chain: the injected error hit op %0d at 0x%03h of endpoint %0d, %s 0x%03h",
                     bad.op, bad.addr, bad.dst, "not the chain READ at", target));
    else if (chain_resends != 1 || chain_resends_elsewhere != 0)
      fail($sformatf("chain: the READ after the corrupted one is %0d resends, %0d other READs",
                     chain_resends, chain_resends_elsewhere));
  end
endtask

task automatic chain_check_end();
  /*verilator no_inline_task*/
  logic [31:0] data;

  chain_read(RegChainStatus, data);
  if (data != '0) fail($sformatf("chain: CHAIN_STATUS 0x%08h with the log empty", data));
  for (int i = 0; i < ChainWords; i++) begin
    chain_read(RegChainLog0 + 12'(4 * i), data);
    if (data != '0) fail($sformatf("chain: CHAIN_LOG%0d 0x%08h with the log empty", i, data));
  end
  chain_read(RegIntStatus, data);
  if (data[ChainOverflowBit] != chain_int_expected[0])
    fail($sformatf("chain: INT_STATUS 0x%08h, CHAIN_OVERFLOW expected %0d", data,
                   chain_int_expected));
  if (data[ChainOverflowBit]) begin
    chain_write(RegIntClear, IntChainOverflow);
    chain_read(RegIntStatus, data);
    if (data[ChainOverflowBit]) fail("chain: INT_CLEAR left CHAIN_OVERFLOW set");
  end
  if (chain_int_expected == 0 && chain_overflow_seen != 0)
    fail($sformatf("chain: CHAIN_STATUS.OVERFLOW seen at %0d entries", chain_overflow_seen));

  if (chain_stall_domain != ChainNone) begin
    $display("MEASURE chain domain=%0d wait_cycles=%0d", chain_stall_domain,
             u_device.stall_cycles[chain_stall_domain]);
    if (u_device.stall_cycles[chain_stall_domain] < chain_stall_min)
      fail($sformatf("chain: domain %0d waited %0d cycles, the chain buffer never filled",
                     chain_stall_domain, u_device.stall_cycles[chain_stall_domain]));
  end
  chain_check_tables();
  chain_check_reads();
  chain_check_errors();
  chain_check_injection();
  $display("MEASURE chain sessions=%0d entries_logged=%0d with_vector=%0d model_entries=%0d",
           chain_sessions, chain_logged, chain_flagged, chain_entry_count);
endtask

// Plain flow end
task automatic chain_finish();
  /*verilator no_inline_task*/
  if (!chain_enable) return;
  chain_close();
  chain_pause();
  chain_check_end();
endtask

// Multi-program flow end
task automatic chain_end();
  /*verilator no_inline_task*/
  chain_close();
  chain_pause();
  chain_check_end();
  check_verdicts();
  check_registers();
  check_fail_log();
  check_models();
  report_measures();
  if (resets_port_errors != 0)
    $display("chain: %0d port errors during the reset", resets_port_errors);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask

// ==========================================================================
// Programs
// ==========================================================================

task automatic chain_run_program(input int unsigned p, input bit wait_end);
  /*verilator no_inline_task*/
  program_registers();
  u_device.u_apb.write(RegBaseKeyOff, cp_base[p]);
  $display("chain: program %0d at 0x%08h started at cycle %0d", p, cp_base[p], cycle);
  pulse_key_off();
  if (wait_end) chain_program_end(p);
endtask

task automatic chain_program_end(input int unsigned p);
  /*verilator no_inline_task*/
  logic [31:0] data;

  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  u_device.u_apb.read(RegStatus, data);
  if (cp_result[p] != 0 && ((data >> ProgResultLsb) & 7) != cp_result[p])
    fail($sformatf("chain: program %0d ended with PROG_RESULT %0d, expected %0d", p,
                   (data >> ProgResultLsb) & 7, cp_result[p]));
  chain_close();
  if (p + 1 < chain_programs) u_device.u_apb.write(RegIntClear, IntProgEnd);
endtask

// ==========================================================================
// Endpoint access over JTAG
// ==========================================================================

task automatic chain_unlock();
  /*verilator no_inline_task*/
  logic [7:0] status;

  auth_start();
  unlock_attempt(1'b1, 1'b1, status);
  expect_status(status, 1'b1, 1'b0, 0, "unlock for endpoint access");
endtask

task automatic chain_ep_read(input int unsigned d, input logic [10:0] address,
                             output logic [31:0] data);
  /*verilator no_inline_task*/
  logic [50:0] result;

  ring_access(1'b0, d, address, '0, result);
  if (result[49:32] != 0)
    fail($sformatf("chain: JTAG READ of 0x%03h at endpoint %0d gives 0x%013h", address, d, result));
  data = result[31:0];
endtask

task automatic chain_ep_write(input int unsigned d, input logic [10:0] address,
                              input logic [31:0] data);
  /*verilator no_inline_task*/
  logic [50:0] result;

  ring_access(1'b1, d, address, data, result);
  if (result[49:32] != 0)
    fail($sformatf("chain: JTAG WRITE of 0x%08h to 0x%03h at endpoint %0d gives 0x%013h", data,
                   address, d, result));
endtask

// The fail FIFO head of endpoint d, read over JTAG, against model entry e
// of session k. EP_CHAIN shows the faulty parity itself.
task automatic chain_ep_head(input int unsigned d, input int unsigned k, input int unsigned e,
                             output logic [31:0] head0);
  /*verilator no_inline_task*/
  logic [31:0]          word   [4];
  logic [31:0]          data;
  logic [NumChains-1:0] parity;

  chain_ep_read(d, EpFailHead, word[0]);
  head0 = word[0];
  if (!word[0][31]) begin
    chain_mismatch(k, $sformatf("EP_FAIL_HEAD0 0x%08h, no entry for window %0d", word[0],
                                ce_window[e]));
    return;
  end
  chain_ep_read(d, EpFailHead + 11'd1, word[1]);
  chain_ep_read(d, EpFailHead + 11'd2, word[2]);
  chain_ep_read(d, EpFailHead + 11'd3, word[3]);

  // The endpoint keeps the vector of every entry of a chain session
  chain_compare_head(k, e, word, word[0][FailLogChainBit], ce_has_raw[e], "EP_FAIL_HEAD");
  for (int i = 0; i < ChainWords; i++) begin
    chain_ep_read(d, EpChainFirst + 11'(i), data);
    parity[32*i+:32] = data;
  end
  if (!word[0][FailLogChainBit]) begin
    if (parity != '0)
      chain_mismatch(k, $sformatf("window %0d: no chain flag, EP_CHAIN shows chains %s",
                                  ce_window[e], chain_bits(parity)));
  end else if (!ce_has_raw[e])
    chain_mismatch(k, $sformatf("window %0d has no model parity", ce_window[e]));
  else if (parity != ce_raw[e])
    chain_mismatch(k, $sformatf("window %0d: EP_CHAIN differs from the model in chains %s",
                                ce_window[e], chain_bits(parity ^ ce_raw[e])));
endtask

// ==========================================================================
// Session started over JTAG
// ==========================================================================

int unsigned chain_seeds_pushed;
int unsigned chain_goldens_pushed;

// Buffer refill
task automatic chain_tester_refill(input int unsigned d);
  /*verilator no_inline_task*/
  logic [31:0] buffers;

  chain_ep_read(d, EpBuffersAddr, buffers);
  for (int n = buffers[1:0]; n < EpBufferDepth && chain_seeds_pushed < tester_seed.size(); n++)
  begin
    chain_ep_write(d, EpSeedLo, tester_seed[chain_seeds_pushed][31:0]);
    chain_ep_write(d, EpSeedLo + 11'd1, tester_seed[chain_seeds_pushed][63:32]);
    chain_ep_write(d, EpSeedPush, tester_mask_seed[chain_seeds_pushed]);
    chain_seeds_pushed++;
  end
  for (int n = buffers[9:8]; n < EpBufferDepth && chain_goldens_pushed < tester_golden.size();
       n++) begin
    chain_ep_write(d, EpGoldenLo, tester_golden[chain_goldens_pushed][31:0]);
    chain_ep_write(d, EpGoldenPush, tester_golden[chain_goldens_pushed][63:32]);
    chain_goldens_pushed++;
  end
endtask

// Tester setup
task automatic chain_tester_start(input int unsigned d, input logic [7:0] tag);
  /*verilator no_inline_task*/
  logic [31:0] status;

  if (!tester_cfg[0][EpCfg0ChainBit]) fail("chain: the tester's EP_CFG0 has no chain capture");
  for (int k = 0; k < 3; k++) chain_ep_write(d, EpCfg0 + 11'(k), tester_cfg[k]);
  for (int i = 0; i < ChainWords; i++) chain_ep_write(d, EpMaskBase + 11'(i), tester_mask[i]);
  chain_seeds_pushed = 0;
  chain_goldens_pushed = 0;
  chain_tester_refill(d);
  chain_ep_write(d, EpCtrl, {16'h0, tag, 8'h01});
  chain_ep_read(d, EpStatus, status);
  if (status[31:24] != tag || status[23:21] == SESS_IDLE || status[23:21] == SESS_ENDED)
    fail($sformatf("chain: EP_STATUS 0x%08h after the tester's START", status));
  $display("chain: tester session on domain %0d with tag 0x%02h started at cycle %0d, %s", d, tag,
           cycle, $sformatf("EP_CFG0 0x%08h EP_CFG1 0x%08h", tester_cfg[0], tester_cfg[1]));
endtask

// Tester run
task automatic chain_tester_run(input int unsigned d, input bit remove, output logic [31:0] status);
  /*verilator no_inline_task*/
  logic [31:0] head0;
  logic [31:0] buffers;
  int unsigned k;
  int unsigned e;
  int unsigned polls;

  k = chain_tester_session;
  for (polls = 0; polls < ChainTesterPolls; polls++) begin
    chain_ep_read(d, EpStatus, status);
    if (status[15:12] != 0 && remove) begin
      if (k == ChainNone || cd_next[k] >= cs_entries[k].size()) begin
        fail($sformatf("chain: tester's EP_STATUS 0x%08h shows an entry beyond the model's %0d",
                       status, chain_tester_entries));
        break;
      end
      e = cs_entries[k][cd_next[k]];
      chain_ep_head(d, k, e, head0);
      cd_next[k]++;
      cd_read[k]++;
      chain_logged++;
      if (head0[FailLogChainBit]) chain_flagged++;
      chain_ep_write(d, EpFailRemove, 32'(head0[23:16]));
      continue;
    end
    if (status[23:21] == SESS_ENDED) break;
    if (!remove) begin
      chain_ep_read(d, EpBuffersAddr, buffers);
      if (buffers[21:20] == EpBufferDepth) break;
    end
    chain_tester_refill(d);
  end
  if (polls == ChainTesterPolls)
    fail($sformatf("chain: tester session still running after %0d polls, EP_STATUS 0x%08h", polls,
                   status));
endtask

task automatic chain_jtag_case();
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] data;
  logic [ 7:0] tag;
  int unsigned d;
  int unsigned k;
  int unsigned verdict;
  int unsigned resets_before;

  d = tester_domain;
  tag = TesterTag;
  k = chain_tester_session;
  if (chain_flow == ChainJtagAbort && d != chain_abort_domain)
    fail($sformatf("chain: abort of domain %0d, the tester runs domain %0d", chain_abort_domain, d));
  program_registers();
  chain_tester_active = 1'b1;
  chain_unlock();
  chain_tester_start(d, tag);
  resets_before = u_device.responder_resets[d];

  if (chain_flow == ChainJtag) begin
    chain_tester_run(d, 1'b1, status);
    verdict = chain_tester_entries != 0 ? VerdictFail : VerdictPass;
    if (status[23:21] != SESS_ENDED || status[31:24] != tag || status[20:18] != verdict)
      fail($sformatf("chain: tester session ends with EP_STATUS 0x%08h, expected tag 0x%02h %s %0d",
                     status, tag, "ENDED with verdict", verdict));
    chain_ep_read(d, EpFailHead, data);
    if (data[31]) fail($sformatf("chain: EP_FAIL_HEAD0 0x%08h after the last removal", data));
    for (int i = 0; i < ChainWords; i++) begin
      chain_ep_read(d, EpChainFirst + 11'(i), data);
      if (data != '0) fail($sformatf("chain: EP_CHAIN%0d 0x%08h with the fail FIFO empty", i, data));
    end
    if (k != ChainNone && cd_next[k] != cs_entries[k].size())
      chain_mismatch(k, $sformatf("tester read %0d of %0d entries", cd_next[k],
                                  cs_entries[k].size()));
  end else begin
    // Left undrained until abort_req
    chain_tester_run(d, 1'b0, status);
    chain_ep_read(d, EpBuffersAddr, data);
    if (data[21:20] != EpBufferDepth)
      fail($sformatf("chain: EP_BUFFERS 0x%08h, the chain buffer never filled", data));
    chain_ep_read(d, EpCounts0Addr, status);
    repeat (2000) @(posedge clk);
    chain_ep_read(d, EpCounts0Addr, data);
    if (data != status || !u_device.dom_iso_req[d] || chain_wait_run[d] < ChainLongWait)
      fail($sformatf("chain: undrained tester session not waiting (EP_COUNTS0 0x%08h, then %s",
                     status, $sformatf("0x%08h, wait of %0d cycles)", data, chain_wait_run[d])));
    $display("chain: %s at cycle %0d with the tester session waiting",
             chain_abort_kind == 1 ? "SW_ABORT" : "abort_req", cycle);
    if (chain_abort_kind == 1) begin
      chain_write(RegCtrl, CtrlSwAbort);
      for (int n = 0; n < ChainGiveUp && u_device.dom_iso_req[d]; n++) @(posedge clk);
    end else begin
      u_device.abort_req <= 1'b1;
      repeat (ChainWaitRun) @(posedge clk);
      chain_read(RegStatus, data);
      if (data[1:0] != 2'b00)
        fail($sformatf("chain: STATUS 0x%08h during abort_req with no program running", data));
      for (int n = 0; n < ChainGiveUp && u_device.dom_iso_req[d]; n++) @(posedge clk);
      repeat (ChainAbortHold) @(posedge clk);
      u_device.abort_req <= 1'b0;
    end
    chain_read(RegVerdict0 + 12'(4 * d), data);
    if (data != '0) fail($sformatf("chain: VERDICT%0d 0x%08h after the tester session", d, data));
    if (u_device.dom_iso_req[d]) fail("chain: the abort left the tester session's domain isolated");
    else if (u_device.responder_resets[d] == resets_before)
      fail("chain: the tester session's domain was released without a reset");
    if (u_device.u_fc.events.size() != 0)
      fail("chain: fault collector event for the tester session");
    chain_ep_read(d, EpStatus, status);
    if (status[31:24] != tag || status[23:21] != SESS_ENDED || status[20:18] != VERDICT_ABORT)
      fail($sformatf("chain: EP_STATUS 0x%08h after the abort, expected tag 0x%02h ENDED ABORT",
                     status, tag));
    $display("chain: tester session ended, EP_STATUS 0x%08h at cycle %0d", status, cycle);
  end
  if (k != ChainNone) cd_closed[k] = 1'b1;
  chain_tester_active = 1'b0;
  chain_read(RegFailLog0, data);
  if (data[31]) fail($sformatf("chain: FAIL_LOG0 0x%08h after a tester session", data));

  chain_run_program(0, 1'b1);
  chain_end();
endtask

// ==========================================================================
// Abort during a drain or while the sequencer waits
// ==========================================================================

// First session of a domain
function automatic int unsigned chain_session_of(input int unsigned d);
  for (int k = 0; k < chain_sessions; k++)
    if (cs_domain[k] == d && cs_mode[k] != ChainTester) return k;
  return ChainNone;
endfunction

// Gate on a domain's tables
task automatic chain_gate_domain(input int unsigned d);
  /*verilator no_inline_task*/
  logic [31:0] low;
  logic [31:0] high;

  low  = '1;
  high = '0;
  for (int t = 0; t < chain_tables; t++) begin
    if (!ct_members[t][d]) continue;
    if ((ct_base[t] & 32'hFFFF_FFC0) < low) low = ct_base[t] & 32'hFFFF_FFC0;
    if ((ct_base[t] & 32'hFFFF_FFC0) + 32'(ChainEntryBytes * ct_entries[t]) - 1 > high)
      high = (ct_base[t] & 32'hFFFF_FFC0) + 32'(ChainEntryBytes * ct_entries[t]) - 1;
  end
  chain_gate(low, high);
endtask

// Leftovers after an abort
task automatic chain_check_leftovers(input int unsigned d, input int unsigned k);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [31:0] head0;
  int unsigned position;

  if (!auth_table_loaded) begin
    fail("chain: the abort case has no unlock table, so its leftovers cannot be read");
    return;
  end
  chain_tester_active = 1'b1;
  chain_unlock();
  chain_ep_read(d, EpBuffersAddr, data);
  $display("MEASURE chain leftover EP_BUFFERS=0x%08h chain_count=%0d", data, data[21:20]);
  if (data[21:20] != EpBufferDepth)
    fail($sformatf("chain: EP_BUFFERS 0x%08h after the abort, both chain entries expected", data));

  // Head pushed or not
  position = cd_next[k];
  chain_ep_read(d, EpFailHead, head0);
  if (position > 0 && head0[15:0] == ce_window[cs_entries[k][position-1]]) position--;
  if (position >= cs_entries[k].size()) begin
    chain_mismatch(k, $sformatf("EP_FAIL_HEAD0 0x%08h after the abort, beyond the model", head0));
  end else begin
    chain_ep_head(d, k, cs_entries[k][position], head0);
  end
  chain_tester_active = 1'b0;
endtask

task automatic chain_abort_case();
  /*verilator no_inline_task*/
  int unsigned d;
  int unsigned k;
  bit          waited;
  longint      held_done;

  d = chain_abort_domain;
  k = chain_session_of(d);
  if (k == ChainNone) begin
    fail($sformatf("chain: no session of domain %0d in program 0", d));
    chain_end();
  end
  if (chain_abort_point == 1) chain_gate_domain(d);
  chain_hold = 1'b0;
  chain_run_program(0, 1'b0);

  waited = 1'b0;
  for (int n = 0; n < ChainGiveUp && !waited; n++) begin
    @(posedge clk);
    if (chain_abort_point == 0) waited = chain_read_open[d] && chain_wait_run[d] >= ChainWaitRun;
    else waited = u_device.u_mem.gate_pending() != 0 && chain_wait_run[d] >= ChainLongWait;
  end
  if (!waited) fail("chain: the abort condition was never reached");
  $display("chain: %s at cycle %0d, %s, %0d entries logged", chain_abort_kind == 1 ? "SW_ABORT" :
           "abort_req", cycle, chain_abort_point == 0 ? "chain READ outstanding" :
           "chain table read held", cd_read[k]);
  if (chain_abort_kind == 1) begin
    u_device.u_apb.write(RegCtrl, CtrlSwAbort);
  end else begin
    u_device.abort_req <= 1'b1;
    repeat (ChainAbortHold) @(posedge clk);
    u_device.abort_req <= 1'b0;
  end

  // Beats still owed reach the scheduler only after the abort, and the next
  // session on the domain must start after the last of them
  held_done = 0;
  if (chain_abort_point == 1) begin
    repeat (ChainBeatsAfterAbort) @(posedge clk);
    u_device.u_mem.gate_credits = ChainGiveUp;
    for (int n = 0; n < ChainGiveUp && (u_device.u_mem.gate_pending() != 0 ||
                                        u_device.u_mem.gate_burst); n++)
      @(posedge clk);
    held_done = u_device.u_mem.gate_done_cycle;
    u_device.u_mem.gate_enable = 1'b0;
    $display("MEASURE chain held_bursts=%0d last_held_beat=%0d", u_device.u_mem.gate_bursts,
             held_done);
  end
  chain_program_end(0);
  chain_pause();
  chain_check_leftovers(d, k);

  chain_hold = 1'b0;
  chain_run_program(1, 1'b1);
  if (chain_start_cycle[d] < held_done)
    fail($sformatf("chain: START to domain %0d at cycle %0d, the held beats returned until %0d",
                   d, chain_start_cycle[d], held_done));
  chain_end();
endtask

// ==========================================================================
// Full chain log and full fail log
// ==========================================================================

localparam int unsigned LogFullCalibrations = 2;
localparam int unsigned LogFullToChainFull = 4;

// Lets one held table read of the chain session pass once its chain READs
// are answered, and returns the cycle of the opening. Nothing later can be
// reached without it, so the test ends there.
task automatic log_full_release(input int unsigned d, input int unsigned entry,
                                output longint opened);
  /*verilator no_inline_task*/
  for (int n = 0; n < ChainGiveUp && (u_device.u_mem.gate_pending() == 0 ||
                                      chain_reads[d] < ChainReadsPerEntry * (entry + 1) ||
                                      chain_read_open[d]); n++)
    @(posedge clk);
  repeat (ChainGateMargin) @(posedge clk);
  @(negedge clk);
  for (int n = 0; n < ChainGiveUp && !u_device.u_mem.gate_ready(); n++) @(negedge clk);
  if (!u_device.u_mem.gate_ready()) begin
    fail($sformatf("log_full: the table read of chain entry %0d never came up", entry));
    chain_end();
  end
  u_device.u_mem.gate_credits++;
  opened = cycle;
endtask

task automatic log_full_arrival(input int unsigned count, input string step);
  /*verilator no_inline_task*/
  for (int n = 0; n < ChainGiveUp && chain_arrivals < count; n++) @(posedge clk);
  if (chain_arrivals < count) begin
    fail($sformatf("log_full: no arrival %s", step));
    chain_end();
  end
  repeat (4) @(posedge clk);
endtask

task automatic log_full_levels(input int unsigned fail_level, input int unsigned chain_level,
                               input bit overflow, input string step);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [31:0] status;

  chain_read(RegFailLog1, data);
  chain_read(RegChainStatus, status);
  $display("log_full: %s: fail log LEVEL %0d, CHAIN_STATUS 0x%08h", step, data[20:16], status);
  if (data[20:16] != fail_level || status[2:0] != chain_level ||
      status[ChainOverflowBit] != overflow)
    fail($sformatf("log_full: %s: fail log LEVEL %0d CHAIN_STATUS 0x%08h, %s %0d %0d %0b", step,
                   data[20:16], status, "expected LEVEL, chain LEVEL and OVERFLOW", fail_level,
                   chain_level, overflow));
endtask

// The head has been read, and FAIL_POP is given so that its access phase is
// the arrival cycle of the next held entry
task automatic log_full_pop_at_arrival(input int unsigned d, input int unsigned entry,
                                       input longint delay, input int unsigned arrivals,
                                       input string step);
  /*verilator no_inline_task*/
  longint opened;

  chain_pop_hit = 1'b0;
  log_full_release(d, entry, opened);
  repeat (delay - 1) @(negedge clk);
  u_device.u_apb.write(RegFailPop, 32'h1);
  log_full_arrival(arrivals, step);
  $display("MEASURE log_full %s pop_cycle=%0d arrival_cycle=%0d hit=%0b", step, chain_pop_cycle,
           chain_arrival_cycle, chain_pop_hit);
  if (!chain_pop_hit)
    fail($sformatf("log_full: %s: FAIL_POP in cycle %0d, the entry arrived in cycle %0d", step,
                   chain_pop_cycle, chain_arrival_cycle));
endtask

task automatic chain_log_full_case();
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint      opened;
  longint      delay[LogFullCalibrations];
  int unsigned off_domain;
  int unsigned d;
  int unsigned k;
  int unsigned base_arrivals;
  int unsigned entry;
  int unsigned level;
  bit          taken;

  off_domain = chain_full_off_domain;
  d = chain_full_domain;
  k = chain_session_of(d);
`ifdef JLB_GATE_LEVEL
  fail("log_full: the arrival probe is not available on the netlist");
  chain_end();
`endif
  if (k == ChainNone) begin
    fail($sformatf("log_full: no session on domain %0d", d));
    chain_end();
  end
  chain_gate_domain(d);
  chain_run_program(0, 1'b0);

  // Capture-off sessions fill the log
  for (int n = 0; n < ChainGiveUp * 4 &&
       u_device.u_fc.count(off_domain) < domain_sessions[off_domain].size(); n++)
    @(posedge clk);
  repeat (100) @(posedge clk);
  base_arrivals = chain_arrivals;
  log_full_levels(RegFailLogDepth, 0, 1'b0, "capture-off sessions reported");

  // Arrivals into the full log are dropped with their vectors. The delay from
  // the opening to the arrival is measured on them.
  entry = 0;
  for (int c = 0; c < LogFullCalibrations; c++) begin
    log_full_release(d, entry, opened);
    log_full_arrival(base_arrivals + entry + 1, "of a held chain entry");
    delay[c] = chain_arrival_cycle - opened;
    if (!chain_arrival_flag) fail("log_full: the chain session's entry arrived without its vector");
    log_full_levels(RegFailLogDepth, 0, 1'b0, $sformatf("entry %0d dropped", entry));
    entry++;
  end
  $display("MEASURE log_full arrival_delays=%0d,%0d", delay[0], delay[1]);
  if (delay[0] != delay[1]) fail("log_full: the arrival delay after the opening is not fixed");

  // Both logs full of entries without vectors: the pop makes room in the
  // fail log, and the chain log has room of its own
  chain_read_entry(taken);
  log_full_pop_at_arrival(d, entry, delay[1], base_arrivals + entry + 1, "capture-off head");
  log_full_levels(RegFailLogDepth, 1, 1'b0, "pop of a head without vector in the arrival cycle");
  entry++;

  // Chain log full, fail log not
  for (int n = 0; n < LogFullToChainFull; n++) begin
    chain_drain_step(taken);
    if (!taken) fail("log_full: fail log empty while the capture-off entries were popped");
  end
  for (int n = 0; n < ChainLogDepth; n++) begin
    log_full_release(d, entry, opened);
    log_full_arrival(base_arrivals + entry + 1, "with the fail log not full");
    entry++;
  end
  log_full_levels(RegFailLogDepth, ChainLogDepth, 1'b1, "chain log full");
  chain_read(RegIntStatus, data);
  if (!data[ChainOverflowBit])
    fail($sformatf("log_full: INT_STATUS 0x%08h after a dropped vector", data));

  // Both logs full with a head that has its vector: the capture-off entries
  // are read out, and the chain entries that follow find the chain log full
  chain_read(RegFailLog1, data);
  level = data[20:16];
  for (int n = 0; n + ChainLogDepth + 1 < level; n++) begin
    chain_drain_step(taken);
    if (!taken) fail("log_full: fail log empty while the capture-off entries were popped");
  end
  chain_read(RegFailLog1, data);
  for (int n = data[20:16]; n < RegFailLogDepth; n++) begin
    log_full_release(d, entry, opened);
    log_full_arrival(base_arrivals + entry + 1, "into the chain log full");
    entry++;
  end
  log_full_levels(RegFailLogDepth, ChainLogDepth, 1'b1, "both logs full");
  chain_read_entry(taken);
  log_full_pop_at_arrival(d, entry, delay[1], base_arrivals + entry + 1, "head with its vector");
  log_full_levels(RegFailLogDepth, ChainLogDepth, 1'b1,
                  "pop of a head with its vector in the arrival cycle");
  entry++;

  // Software drain of the rest
  u_device.u_mem.gate_enable = 1'b0;
  chain_hold = 1'b0;
  chain_program_end(0);

  // The entries of the chain session that reached the log: the first four
  // with vectors, then none until the one that arrived with the last pop
  if (cd_seen_entry[k].size() < entry - LogFullCalibrations) begin
    chain_mismatch(k, $sformatf("%0d entries logged, %0d expected at least",
                                cd_seen_entry[k].size(), entry - LogFullCalibrations));
  end else begin
    for (int n = 0; n < entry - LogFullCalibrations; n++) begin
      if (cd_seen_entry[k][n] != LogFullCalibrations + n ||
          cd_seen_flag[k][n] != (n < ChainLogDepth || n == entry - LogFullCalibrations - 1))
        chain_mismatch(k, $sformatf("logged entry %0d is model entry %0d with CHAIN %0b", n,
                                    cd_seen_entry[k][n], cd_seen_flag[k][n]));
    end
  end
  chain_end();
endtask

// ==========================================================================
// One reset alone in mid drain
// ==========================================================================

task automatic chain_reset_case();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [79:0] captured;
  logic        tdo;
  int unsigned reset_counts[NumDomains];
  int unsigned d;
  int unsigned k;
  int unsigned events_before;
  longint      start;
  bit          cleared;
  string       name;

  d = chain_reset_domain;
  k = chain_session_of(d);
  case (chain_reset_kind)
    1: begin
      resets_kind = ResetsPor;
      name = "por_n";
    end
    2: begin
      resets_kind = ResetsRst;
      name = "rst_n";
    end
    3: begin
      resets_kind = ResetsTrst;
      name = "trst_n";
    end
    default: begin
      resets_kind = ResetsPwr;
      name = "power-down";
    end
  endcase
  resets_domain = d;
  cleared = resets_kind == ResetsPor || resets_kind == ResetsRst;
  if (k == ChainNone) fail($sformatf("chain: no chain session of domain %0d in program 0", d));

  chain_hold = 1'b0;
  chain_run_program(0, 1'b0);
  // The drain pauses only where the reset clears the registers, because an
  // APB read in reset waits and would mix words of two entries. A longer
  // pause would fill the chain log.
  for (int n = 0; n < ChainGiveUp && chain_removes[d] < chain_reset_entries; n++) @(posedge clk);
  if (cleared) chain_pause();
  for (int n = 0; n < ChainGiveUp && !chain_read_open[d]; n++) @(posedge clk);
  if (!chain_read_open[d] || !u_device.dom_iso_req[d])
    fail($sformatf("%s: no chain READ outstanding in the session on domain %0d", name, d));

  for (int n = 0; n < NumDomains; n++) reset_counts[n] = u_device.responder_resets[n];
  resets_iso_at_assert = u_device.dom_iso_req;
  resets_repair_at_assert = u_device.dom_repair_done;
  events_before = u_device.u_fc.events.size();
  if (cleared && events_before != 0)
    fail($sformatf("%s: %0d sessions of program 0 reported before the reset cut them", name,
                   events_before));
  if (resets_kind == ResetsTrst) u_device.u_jtag.step(1'b1, 1'b0, tdo);
  @(negedge clk);
  $display("chain: %s asserted at cycle %0d, chain READ to domain %0d %s, %0d removed", name,
           cycle, d, chain_read_open[d] ? "outstanding" : "not outstanding", chain_removes[d]);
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
  end else if (cleared) begin
    sync_armed = '1;
  end
  repeat (chain_reset_cycles) @(posedge clk);

  // The bus must be free for the access in the first cycle after the release
  chain_pause();
  @(negedge clk);
  case (resets_kind)
    ResetsPor: por_n = 1'b1;
    ResetsRst: rst_n = 1'b1;
    ResetsTrst: trst_n = 1'b1;
    default: u_device.dom_pwr_on[d] = 1'b1;
  endcase
  resets_active = 1'b0;

  // First cycle after the release
  start = cycle;
  if (resets_kind == ResetsTrst) begin
    u_device.u_jtag.step(1'b0, 1'b0, tdo);
    u_device.u_jtag.shift_dr(32, '0, captured);
    if (captured[31:0] != IdCode)
      fail($sformatf("trst_n: first DR scan after the release gives 0x%08h, not IDCODE",
                     captured[31:0]));
    chain_read(RegChainStatus, data);
  end else begin
    chain_read(RegChainStatus, data);
    $display("MEASURE first_apb_read_cycles=%0d chain_status=0x%08h", cycle - start, data);
    if (cycle - start > (cleared ? 1 + SyncWaitStates : 1))
      fail($sformatf("%s: first APB read after the release took %0d cycles", name, cycle - start));
    if (cleared && data != '0)
      fail($sformatf("%s: CHAIN_STATUS 0x%08h after the release, expected 0", name, data));
    if (!cleared && data[2:0] > ChainLogDepth)
      fail($sformatf("%s: CHAIN_STATUS 0x%08h after the release", name, data));
  end
  if (cleared) begin
    chain_read(RegFailLog0, data);
    if (data != '0) fail($sformatf("%s: FAIL_LOG0 0x%08h after the release", name, data));
    chain_read(RegIntStatus, data);
    if (data != '0) fail($sformatf("%s: INT_STATUS 0x%08h after the release", name, data));
  end

  // What the specification gives after each reset
  if (resets_kind == ResetsPor) begin
    for (int n = 0; n < NumDomains; n++) if (resets_iso_at_assert[n]) session_index[n]--;
  end
  if (resets_kind == ResetsRst) expect_recovery(resets_iso_at_assert, reset_counts, name);
  if (resets_kind == ResetsPwr) expect_recovery(NumDomains'(1) << d, reset_counts, name);
  if (cleared) begin
    if (u_device.u_fc.events.size() != events_before)
      fail($sformatf("%s: %0d fault collector events for sessions it cut", name,
                     u_device.u_fc.events.size() - events_before));
    chain_close();
    chain_restart();
    chain_run_program(chain_programs > 1 ? 1 : 0, 1'b1);
  end else begin
    chain_hold = 1'b0;
    chain_program_end(0);
    if (chain_programs > 1) chain_run_program(1, 1'b1);
  end

  // With no program after a power-down, a tester's READ is the first request
  // to the domain: it must follow a SYNC, and the endpoint must read as reset
  if (resets_kind == ResetsPwr && !sync_seen[d]) begin
    chain_pause();
    chain_tester_active = 1'b1;
    chain_unlock();
    chain_ep_read(d, EpStatus, data);
    $display("chain: EP_STATUS 0x%08h of domain %0d after its power returned", data, d);
    if (data[31:24] != 0 || data[23:21] != SESS_IDLE || data[20:18] != VERDICT_NONE)
      fail($sformatf("%s: EP_STATUS 0x%08h, expected tag 0, IDLE and NONE", name, data));
    chain_tester_active = 1'b0;
  end
  for (int n = 0; n < NumDomains; n++) begin
    if (sync_armed[n] && !sync_seen[n])
      $display("chain: no packet to endpoint %0d after %s", n, name);
  end
  if (sync_armed != '0 && (sync_armed & sync_seen) == '0)
    fail($sformatf("%s: no packet to any endpoint after the release", name));
  chain_end();
endtask

// ==========================================================================
// Entry
// ==========================================================================

task automatic chain_case();
  /*verilator no_inline_task*/
  case (chain_flow)
    ChainAbort: chain_abort_case();
    ChainLogFull: chain_log_full_case();
    ChainJtag, ChainJtagAbort: chain_jtag_case();
    ChainReset: chain_reset_case();
    default: ;
  endcase
endtask
