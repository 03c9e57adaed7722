// ============================================================================
// tb_top_group.svh
// Group session checks of tb_top
// ============================================================================

// ==========================================================================
// Constants
// ==========================================================================

localparam int unsigned GroupMaxEntries = 16;
localparam int unsigned GroupMaxTables = 64;
localparam int unsigned GroupMaxPairs = 16;
localparam int unsigned GroupBlockWords = 16;
localparam int unsigned GroupKindMemory = 1;
localparam int unsigned GroupNumPhases = 2;

// Largest spread of the members' first shift cycles after one GO, before
// the waits of GO in the insertion FIFOs of the nodes between them
localparam int unsigned GroupSkewBound = 3;

// Longest wait of a passing word at one node, the longest response
localparam int unsigned GroupNodeWaitMax = 6;

// Cycles from the program end pulse to the checks, well before the bench
// reads its registers
localparam int unsigned GroupCheckDelay = 20;

// ==========================================================================
// Case data
// ==========================================================================

bit          group_mode;
bit          group_checked;

// Writes every member must apply, per descriptor of the program
bit          gexp_valid      [GroupMaxEntries];
logic [ 3:0] gexp_members    [GroupMaxEntries];
int unsigned gexp_kind       [GroupMaxEntries];
logic [31:0] gexp_start      [GroupMaxEntries];
logic [31:0] gexp_cfg        [GroupMaxEntries] [3];
logic [31:0] gexp_block      [GroupMaxEntries] [GroupBlockWords];
logic [95:0] gexp_seeds      [GroupMaxEntries] [$];
logic [63:0] gexp_goldens    [GroupMaxEntries] [$];

// Tables whose reads are counted
int unsigned group_table_count;
int unsigned group_table_entry [GroupMaxTables];
int unsigned group_table_kind  [GroupMaxTables];
logic [31:0] group_table_low   [GroupMaxTables];
logic [31:0] group_table_high  [GroupMaxTables];
longint      group_table_bytes [GroupMaxTables];
int unsigned group_word_reads  [logic [31:0]];

// Sessions of one domain that must report alike, and descriptors whose
// tables must be read alike
int unsigned group_pair_count;
int unsigned group_pair_domain [GroupMaxPairs];
int unsigned group_pair_first  [GroupMaxPairs];
int unsigned group_pair_second [GroupMaxPairs];
int unsigned group_axi_count;
int unsigned group_axi_group   [GroupMaxPairs];
int unsigned group_axi_single  [GroupMaxPairs];

// Acceptance run: link loads of two phases and reseed stalls of one
bit          group_load_enable;
int unsigned group_load_phase  [GroupNumPhases];
int unsigned group_load_limit;
int unsigned group_load_num;
int unsigned group_load_den;
int unsigned group_load_patterns;
bit          group_stall_enable;
int unsigned group_stall_phase;

// ==========================================================================
// Settings
// ==========================================================================

task automatic group_read_settings(input string path);
  /*verilator no_inline_task*/
  int           fd;
  int           count;
  string        key;
  string        label;
  logic  [63:0] field [NumFields];
  int unsigned  e;

  fd = $fopen(path, "r");
  if (fd == 0) return;
  group_mode = 1'b1;
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%s %h %h %h %h %h %h %s\n", key, field[0], field[1], field[2], field[3],
                    field[4], field[5], label);
    if (count < 8) break;
    e = field[0];
    case (key)
      "gexp_session": begin
        gexp_valid[e]   = 1'b1;
        gexp_members[e] = field[1][3:0];
        gexp_kind[e]    = field[2];
        gexp_start[e]   = field[3][31:0];
      end
      "gexp_cfg": for (int k = 0; k < 3; k++) gexp_cfg[e][k] = field[1+k][31:0];
      "gexp_block": gexp_block[e][field[1]] = field[2][31:0];
      "gexp_seed": gexp_seeds[e].push_back({field[2][63:0], field[3][31:0]});
      "gexp_golden": gexp_goldens[e].push_back(field[2][63:0]);
      "group_table": begin
        group_table_entry[group_table_count] = field[0];
        group_table_kind[group_table_count]  = field[1];
        group_table_low[group_table_count]   = field[2][31:0];
        group_table_high[group_table_count]  = field[3][31:0];
        group_table_count++;
      end
      "group_pair": begin
        group_pair_domain[group_pair_count] = field[0];
        group_pair_first[group_pair_count]  = field[1];
        group_pair_second[group_pair_count] = field[2];
        group_pair_count++;
      end
      "group_axi_pair": begin
        group_axi_group[group_axi_count]  = field[0];
        group_axi_single[group_axi_count] = field[1];
        group_axi_count++;
      end
      "group_iso_delay": u_device.iso_delay[field[0]] = field[1];
      "group_load": begin
        group_load_enable   = 1'b1;
        group_load_phase[0] = field[0];
        group_load_phase[1] = field[1];
        group_load_limit    = field[2];
        group_load_num      = field[3];
        group_load_den      = field[4];
        group_load_patterns = field[5];
      end
      "group_stalls": begin
        group_stall_enable = 1'b1;
        group_stall_phase  = field[0];
      end
      "end": ;
      default: fail($sformatf("unknown group setting %s", key));
    endcase
  end
  $fclose(fd);
endtask

initial begin
  string directory;
  string name;

  if (!$value$plusargs("casedir=%s", directory)) directory = ".";
  if ($value$plusargs("case=%s", name)) group_read_settings({directory, "/", name, ".gcfg"});
end

// ==========================================================================
// Group stream as applied by each member
// ==========================================================================

// Every packet handed to an endpoint is decoded here with the endpoint's
// group receive rules, so the register writes each member applies from the
// group stream are known without looking inside the endpoint.
typedef struct packed {
  logic [10:0] addr;
  logic [31:0] data;
} group_write_t;

ring_flit_t   group_rx_flit       [NumDomains];
group_write_t group_applied       [NumDomains] [$];
logic [ 3:0]  group_expected_seq  [NumDomains];
pkt_hdr_t     group_rx_header     [NumDomains];
logic [31:0]  group_rx_payload    [NumDomains] [$];
logic [15:0]  group_rx_crc        [NumDomains];
bit           group_rx_open       [NumDomains];
int unsigned  group_duplicates    [NumDomains];
int unsigned  group_bad_crc       [NumDomains];
bit           group_session_open  [NumDomains];
int unsigned  group_unicast_writes[NumDomains];
logic [NumDomains-1:0] group_iso_q;

assign group_rx_flit[0] = u_device.u_dut.g_domain[0].u_domain.u_node.node_ep_rx_flit;
assign group_rx_flit[1] = u_device.u_dut.g_domain[1].u_domain.u_node.node_ep_rx_flit;
assign group_rx_flit[2] = u_device.u_dut.g_domain[2].u_domain.u_node.node_ep_rx_flit;
assign group_rx_flit[3] = u_device.u_dut.g_domain[3].u_domain.u_node.node_ep_rx_flit;

// Cover point sources
logic        group_start_p;
int unsigned group_start_count;
bit          group_start_memory;
logic        group_fault_one_p;
logic [NumDomains-1:0] group_report_mask;
logic [NumDomains-1:0] group_report_pending;
int unsigned group_report_fails;
int unsigned group_report_passes;

function automatic int unsigned group_popcount(input logic [3:0] mask);
  return int'(mask[0]) + int'(mask[1]) + int'(mask[2]) + int'(mask[3]);
endfunction

function automatic int unsigned group_highest(input logic [3:0] mask);
  for (int d = NumDomains - 1; d >= 0; d--) if (mask[d]) return d;
  return 0;
endfunction

task automatic group_packet(input int unsigned d);
  /*verilator no_inline_task*/
  pkt_hdr_t    header;
  int unsigned length;
  logic [3:0]  distance;
  logic [31:0] word;

  header = group_rx_header[d];
  length = group_rx_payload[d].size();

  // Group requests for this member
  if (header.op == OP_GSYNC && header.dst[d] && length == 0) begin
    group_expected_seq[d] = header.seq + 4'd1;
  end else if (header.op == OP_GWRITE && header.dst[d] && length == header.len && length != 0)
  begin
    distance = header.seq - group_expected_seq[d];
    if (distance == 0) begin
      group_expected_seq[d]++;
      for (int k = 0; k < length; k++) begin
        word = group_rx_payload[d][k];
        group_applied[d].push_back('{addr: header.addr + 11'(k), data: word});
        if (header.addr + 11'(k) == EpCtrl && word[0]) begin
          group_session_open[d]   = 1'b1;
          group_report_pending[d] = 1'b1;
          mem_kind[d]             = word[2:1];
          mem_kind_seen[d]        = 1'b1;
          if (d == group_highest(header.dst)) begin
            group_start_p        <= 1'b1;
            group_start_count    = group_popcount(header.dst);
            group_start_memory   = word[2:1] == KIND_MEMORY;
            group_report_mask    = header.dst;
            group_report_fails   = 0;
            group_report_passes  = 0;
          end
        end
      end
    end else if (distance >= 8) begin
      group_duplicates[d]++;
    end
  end

  // A member's own stream carries only fail drains during its group session
  if (header.op == OP_WRITE && header.dst == d && group_session_open[d]) begin
    for (int k = 0; k < length; k++) begin
      if (header.addr + 11'(k) != EpFailRemove) begin
        group_unicast_writes[d]++;
        fail($sformatf("domain %0d: own WRITE at 0x%03h during its group session", d,
                       header.addr + 11'(k)));
      end
    end
  end
endtask

always @(posedge clk) begin
  ring_flit_t flit;

  group_start_p     <= 1'b0;
  group_fault_one_p <= 1'b0;
  group_iso_q       <= u_device.dom_iso_req;
  for (int d = 0; d < NumDomains; d++) begin
    flit = group_rx_flit[d];
    if (!u_device.u_dut.ctrl_rst_n || !u_device.dom_pwr_on[d]) begin
      group_expected_seq[d] = '0;
      group_rx_open[d]      = 1'b0;
    end else if (group_mode && flit.valid) begin
      if (flit.sop) begin
        group_rx_header[d] = pkt_hdr_t'(flit.data);
        group_rx_crc[d]    = crc16_step(CrcInit, flit.data, RingW);
        group_rx_payload[d].delete();
        group_rx_open[d]   = 1'b1;
      end else if (flit.eop) begin
        if (group_rx_open[d]) begin
          if (crc16_step(group_rx_crc[d], flit.data, CrcW) == flit.data[CrcW-1:0]) group_packet(d);
          else group_bad_crc[d]++;
        end
        group_rx_open[d] = 1'b0;
      end else begin
        group_rx_payload[d].push_back(flit.data);
        group_rx_crc[d] = crc16_step(group_rx_crc[d], flit.data, RingW);
      end
    end
    if (group_iso_q[d] && !u_device.dom_iso_req[d]) group_session_open[d] = 1'b0;
  end

  // Verdicts of the members of the last group session, for the cover point
  // of a fault in one member only
  if (group_mode && u_device.fc_event_valid && group_report_pending[u_device.fc_event_domain])
  begin
    group_report_pending[u_device.fc_event_domain] = 1'b0;
    if (group_report_mask[u_device.fc_event_domain]) begin
      if (u_device.fc_event_verdict == VerdictFail) group_report_fails++;
      if (u_device.fc_event_verdict == VerdictPass) group_report_passes++;
      if ((group_report_pending & group_report_mask) == '0 && group_report_fails == 1 &&
          group_report_passes + 1 == group_popcount(group_report_mask))
        group_fault_one_p <= 1'b1;
    end
  end
end

// ==========================================================================
// Table reads
// ==========================================================================

always @(posedge clk) begin
  logic [31:0] address;

  if (group_mode && por_n && u_device.axi_arvalid && u_device.axi_arready) begin
    for (int beat = 0; beat <= int'(u_device.axi_arlen); beat++) begin
      address = u_device.axi_araddr + 32'(8 * beat);
      if (group_word_reads.exists(address)) group_word_reads[address]++;
      else group_word_reads[address] = 1;
      for (int t = 0; t < group_table_count; t++)
        if (address >= group_table_low[t] && address <= group_table_high[t])
          group_table_bytes[t] += 8;
    end
  end
end

// ==========================================================================
// Link load and reseed stalls of the acceptance run
// ==========================================================================

longint      group_phase_cycles[GroupNumPhases];
longint      group_phase_words [GroupNumPhases] [NumLinks];
longint      group_stall_start [NumDomains];
longint      group_stalls      [NumDomains];
longint      group_patterns_at [NumDomains];
longint      group_patterns    [NumDomains];
bit          group_stall_done  [NumDomains];
longint      group_shift_cycle [NumDomains];
bit          group_shift_seen  [NumDomains];

// Steady state of a phase: every domain in that session, past its second
// pattern and not within two patterns of its end
function automatic bit group_steady(input int unsigned phase);
  for (int d = 0; d < NumDomains; d++) begin
    if (session_index[d] != phase + 1 || !u_device.dom_iso_req[d]) return 1'b0;
    if (gen_domain_patterns(d) < 2) return 1'b0;
    if (gen_domain_patterns(d) + 2 > group_load_patterns) return 1'b0;
  end
  return 1'b1;
endfunction

always @(posedge clk) begin
  if (group_load_enable && por_n && rst_n) begin
    for (int p = 0; p < GroupNumPhases; p++) begin
      if (group_steady(group_load_phase[p])) begin
        group_phase_cycles[p]++;
        for (int k = 0; k < NumLinks; k++) if (link_flit[k].valid) group_phase_words[p][k]++;
      end
    end
  end

  // Counts are taken at every isolation, because begin_session may count the
  // session in the same cycle, and kept at the release of the stall phase
  if (group_stall_enable && por_n) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (u_device.dom_iso_req[d] && !group_iso_q[d]) begin
        group_stall_start[d] = u_device.stall_cycles[d];
        group_patterns_at[d] = u_device.patterns_seen[d];
      end
      if (session_index[d] == group_stall_phase + 1 && u_device.dom_iso_req[d]) begin
        if (!group_shift_seen[d] && u_device.dom_clk_en[d] && u_device.dom_scan_en[d]) begin
          group_shift_seen[d]  = 1'b1;
          group_shift_cycle[d] = cycle;
        end
      end
      if (session_index[d] == group_stall_phase + 1 && group_iso_q[d] &&
          !u_device.dom_iso_req[d]) begin
        group_stalls[d]     = u_device.stall_cycles[d] - group_stall_start[d];
        group_patterns[d]   = u_device.patterns_seen[d] - group_patterns_at[d];
        group_stall_done[d] = 1'b1;
      end
    end
  end
end

// ==========================================================================
// Start skew after GO
// ==========================================================================

// A GO is followed from its first send on the host link. Members isolated at
// that send are watched until their first shift cycle or their release. A GO
// sent again reaches some members late, so its skew is reported and not
// checked.
bit                    skew_open;
bit                    skew_resent;
bit                    skew_logic;
bit                    skew_ctrl_next;
bit                    skew_start_logic;
logic [ 3:0]           skew_seq;
logic [ 3:0]           skew_mask;
longint                skew_go_cycle;
longint                skew_link_cycle[NumLinks];
logic [NumLinks-1:0]   skew_link_seen;
logic [NumDomains-1:0] skew_watched;
logic [NumDomains-1:0] skew_armed;
logic [NumDomains-1:0] skew_shifted;
longint                skew_shift_cycle[NumDomains];
int unsigned           skew_checks;
int unsigned           skew_exempt;
longint                skew_max;

task automatic skew_close();
  longint      first;
  longint      last;
  int unsigned count;
  string       offsets;
  int unsigned low;
  int unsigned high;
  longint      waits;
  longint      wait_cycles;

  skew_open = 1'b0;
  count = 0;

  // No member leaves the group in the cases of the member probe
  if (group_mode && skew_logic && !skew_resent && skew_shifted != skew_watched)
    fail($sformatf("group %04b: members %04b isolated at GO, %04b shifted", skew_mask,
                   skew_watched, skew_shifted));

  offsets = "";
  for (int d = 0; d < NumDomains; d++) begin
    if (d != 0) offsets = {offsets, "/"};
    if (!skew_shifted[d]) begin
      offsets = {offsets, "-"};
      continue;
    end
    offsets = {offsets, $sformatf("%0d", skew_shift_cycle[d] - skew_go_cycle)};
    if (count == 0 || skew_shift_cycle[d] < first) first = skew_shift_cycle[d];
    if (count == 0 || skew_shift_cycle[d] > last) last = skew_shift_cycle[d];
    count++;
  end
  if (count < 2) return;
  $display("MEASURE group_start_skew=%0d cycles mask=%04b go_seq=%0d resent=%0b %s",
           last - first, skew_mask, skew_seq, skew_resent,
           $sformatf("first_shift_after_go=%s", offsets));
  if (skew_resent) begin
    skew_exempt++;
    return;
  end
  skew_checks++;
  if (last - first > skew_max) skew_max = last - first;

  // GO's own waits at the nodes from the lowest shifted member up to the
  // highest, each hop beyond one cycle
  low  = NumDomains;
  high = 0;
  for (int d = 0; d < NumDomains; d++) begin
    if (!skew_shifted[d]) continue;
    if (d < low) low = d;
    high = d;
  end
  waits = 0;
  for (int n = low; n < high; n++) begin
    if (!skew_link_seen[n] || !skew_link_seen[n+1]) begin
      fail($sformatf("group %04b: GO not seen on the links into nodes %0d and %0d", skew_mask, n,
                     n + 1));
      return;
    end
    wait_cycles = skew_link_cycle[n+1] - skew_link_cycle[n] - 1;
    if (wait_cycles > GroupNodeWaitMax)
      fail($sformatf("group %04b: GO waited %0d cycles at node %0d, most %0d", skew_mask,
                     wait_cycles, n, GroupNodeWaitMax));
    waits += wait_cycles;
  end
  if (waits != 0) $display("MEASURE group_go_node_waits=%0d cycles mask=%04b", waits, skew_mask);
  if (last - first > GroupSkewBound + waits)
    fail($sformatf("group %04b: first shift cycles of members %04b lie %0d cycles apart, bound %0d",
                   skew_mask, skew_shifted, last - first, GroupSkewBound + waits));
endtask

always @(posedge clk) begin
  pkt_hdr_t header;

  if (!(por_n && rst_n)) begin
    skew_open      = 1'b0;
    skew_ctrl_next = 1'b0;
  end else begin
    header = pkt_hdr_t'(link_flit[0].data);

    // Kind of the last group START on the host link
    if (link_flit[0].valid && !link_flit[0].sop && skew_ctrl_next) begin
      skew_start_logic = link_flit[0].data[2:1] == KIND_LOGIC;
      skew_ctrl_next   = 1'b0;
    end
    if (link_flit[0].valid && link_flit[0].sop) begin
      skew_ctrl_next = header.op == OP_GWRITE && header.addr == EpCtrl;
      if (header.op == OP_GWRITE && header.addr == EpGo) begin
        if (skew_open && header.seq == skew_seq && header.dst == skew_mask) begin
          skew_resent = 1'b1;
        end else begin
          if (skew_open) skew_close();
          skew_open     = 1'b1;
          skew_resent   = 1'b0;
          skew_logic    = skew_start_logic;
          skew_seq      = header.seq;
          skew_mask     = header.dst;
          skew_go_cycle = cycle;
          skew_armed    = header.dst & u_device.dom_iso_req & u_device.dom_pwr_on;
          skew_watched  = skew_armed;
          skew_shifted  = '0;
          skew_link_seen = '0;
        end
      end
    end

    // First pass of the open GO over each link
    if (skew_open) begin
      for (int n = 0; n < NumLinks; n++) begin
        pkt_hdr_t link_header;

        link_header = pkt_hdr_t'(link_flit[n].data);
        if (!skew_link_seen[n] && link_flit[n].valid && link_flit[n].sop &&
            link_header.op == OP_GWRITE && link_header.addr == EpGo &&
            link_header.seq == skew_seq && link_header.dst == skew_mask) begin
          skew_link_seen[n]  = 1'b1;
          skew_link_cycle[n] = cycle;
        end
      end
    end

    // First shift cycle of each watched member
    if (skew_open) begin
      for (int d = 0; d < NumDomains; d++) begin
        if (!skew_armed[d]) continue;
        if (!u_device.dom_iso_req[d] || !u_device.dom_pwr_on[d]) begin
          skew_armed[d] = 1'b0;
        end else if (u_device.dom_clk_en[d] && u_device.dom_scan_en[d]) begin
          skew_shifted[d]     = 1'b1;
          skew_shift_cycle[d] = cycle;
          skew_armed[d]       = 1'b0;
        end
      end
      if (skew_armed == '0) skew_close();
    end
  end
end

// ==========================================================================
// Checks
// ==========================================================================

// One member's applied group writes against the descriptors that name it
task automatic group_check_member(input int unsigned d);
  /*verilator no_inline_task*/
  int unsigned  entries     [$];
  int unsigned  index;
  int unsigned  e;
  bit           open;
  bit           started;
  logic  [31:0] cfg         [3];
  bit           cfg_seen    [3];
  logic  [31:0] block       [GroupBlockWords];
  bit           block_seen  [GroupBlockWords];
  logic  [31:0] seed_lo;
  logic  [31:0] seed_hi;
  logic  [31:0] golden_lo;
  logic  [95:0] seeds       [$];
  logic  [63:0] goldens     [$];
  logic  [31:0] start;
  int unsigned  seeds_at_start;
  int unsigned  goldens_at_start;
  int unsigned  gos;
  int unsigned  block_base;
  group_write_t w;

  for (int k = 0; k < GroupMaxEntries; k++)
    if (gexp_valid[k] && gexp_members[k][d]) entries.push_back(k);
  index   = 0;
  open    = 1'b0;
  started = 1'b0;

  for (int n = 0; n <= group_applied[d].size(); n++) begin
    bit boundary;

    // A configuration write after a START begins the next session
    boundary = n == group_applied[d].size();
    if (!boundary) begin
      w = group_applied[d][n];
      boundary = started && (w.addr inside {EpCfg0, EpCfg1, EpCfg2} ||
                             (w.addr >= EpMaskBase && w.addr < EpMaskBase + 16) ||
                             (w.addr >= EpMemSetupBase && w.addr < EpMemSetupBase + 16));
    end

    if (boundary && open) begin
      if (index >= entries.size()) begin
        fail($sformatf("domain %0d: group session %0d applied, the program names it in %0d", d,
                       index + 1, entries.size()));
      end else begin
        e = entries[index];
        block_base = gexp_kind[e] == GroupKindMemory ? EpMemSetupBase : EpMaskBase;
        for (int k = 0; k < 3; k++) begin
          if (gexp_kind[e] == GroupKindMemory && k < 2) begin
            if (cfg_seen[k])
              fail($sformatf("domain %0d group %0d: EP_CFG%0d written in a MEMORY session", d, e,
                             k));
          end else if (!cfg_seen[k] || cfg[k] != gexp_cfg[e][k]) begin
            fail($sformatf("domain %0d group %0d: EP_CFG%0d 0x%08h (written %0b), model 0x%08h",
                           d, e, k, cfg[k], cfg_seen[k], gexp_cfg[e][k]));
          end
        end
        for (int k = 0; k < GroupBlockWords; k++) begin
          if (!block_seen[k] || block[k] != gexp_block[e][k])
            fail($sformatf("domain %0d group %0d: word %0d at 0x%03h is 0x%08h (written %0b), %s",
                           d, e, k, block_base + k, block[k], block_seen[k],
                           $sformatf("model 0x%08h", gexp_block[e][k])));
        end
        if (!started) fail($sformatf("domain %0d group %0d: no START applied", d, e));
        else if (start != gexp_start[e])
          fail($sformatf("domain %0d group %0d: START word 0x%08h, model 0x%08h", d, e, start,
                         gexp_start[e]));
        if (gos != 1) fail($sformatf("domain %0d group %0d: %0d GO writes after START", d, e, gos));
        if (seeds_at_start != (gexp_seeds[e].size() < 2 ? gexp_seeds[e].size() : 2) ||
            goldens_at_start != (gexp_goldens[e].size() < 2 ? gexp_goldens[e].size() : 2))
          fail($sformatf("domain %0d group %0d: START after %0d seeds and %0d goldens", d, e,
                         seeds_at_start, goldens_at_start));
        if (seeds.size() != gexp_seeds[e].size() || goldens.size() != gexp_goldens[e].size())
          fail($sformatf("domain %0d group %0d: %0d seeds and %0d goldens, model %0d and %0d",
                         d, e, seeds.size(), goldens.size(), gexp_seeds[e].size(),
                         gexp_goldens[e].size()));
        for (int k = 0; k < seeds.size() && k < gexp_seeds[e].size(); k++)
          if (seeds[k] != gexp_seeds[e][k])
            fail($sformatf("domain %0d group %0d: seed %0d is 0x%024h, model 0x%024h", d, e, k,
                           seeds[k], gexp_seeds[e][k]));
        for (int k = 0; k < goldens.size() && k < gexp_goldens[e].size(); k++)
          if (goldens[k] != gexp_goldens[e][k])
            fail($sformatf("domain %0d group %0d: golden %0d is 0x%016h, model 0x%016h", d, e, k,
                           goldens[k], gexp_goldens[e][k]));
        $display("MEASURE group=%0d domain=%0d seeds=%0d goldens=%0d preload=%0d/%0d go=%0d",
                 e, d, seeds.size(), goldens.size(), seeds_at_start, goldens_at_start, gos);
      end
      index++;
      open = 1'b0;
    end
    if (n == group_applied[d].size()) break;

    if (!open) begin
      open    = 1'b1;
      started = 1'b0;
      gos     = 0;
      seeds.delete();
      goldens.delete();
      for (int k = 0; k < 3; k++) cfg_seen[k] = 1'b0;
      for (int k = 0; k < GroupBlockWords; k++) block_seen[k] = 1'b0;
    end

    // Register effects of one applied word
    if (w.addr >= EpCfg0 && w.addr <= EpCfg2) begin
      cfg[w.addr-EpCfg0] = w.data;
      cfg_seen[w.addr-EpCfg0] = 1'b1;
    end else if (w.addr >= EpMaskBase && w.addr < EpMaskBase + 16) begin
      block[w.addr-EpMaskBase] = w.data;
      block_seen[w.addr-EpMaskBase] = 1'b1;
    end else if (w.addr >= EpMemSetupBase && w.addr < EpMemSetupBase + 16) begin
      block[w.addr-EpMemSetupBase] = w.data;
      block_seen[w.addr-EpMemSetupBase] = 1'b1;
    end else begin
      case (w.addr)
        EpSeedLo:     seed_lo = w.data;
        EpSeedHi:     seed_hi = w.data;
        EpSeedPush:   seeds.push_back({seed_hi, seed_lo, w.data});
        EpGoldenLo:   golden_lo = w.data;
        EpGoldenPush: goldens.push_back({w.data, golden_lo});
        EpCtrl: begin
          if (started) fail($sformatf("domain %0d: second group START in one session", d));
          started          = 1'b1;
          start            = w.data;
          seeds_at_start   = seeds.size();
          goldens_at_start = goldens.size();
        end
        EpGo: begin
          if (!started) fail($sformatf("domain %0d: group GO before START", d));
          if (w.data[0]) gos++;
        end
        default: fail($sformatf("domain %0d: group write at 0x%03h", d, w.addr));
      endcase
    end
  end
  if (index != entries.size())
    fail($sformatf("domain %0d: %0d group sessions applied, the program names it in %0d", d,
                   index, entries.size()));
endtask

task automatic group_check_tables();
  /*verilator no_inline_task*/
  longint sums[GroupMaxEntries][8];

  foreach (group_word_reads[address]) begin
    if (group_word_reads[address] != 1) begin
      for (int t = 0; t < group_table_count; t++)
        if (address >= group_table_low[t] && address <= group_table_high[t])
          fail($sformatf("table word 0x%08h of descriptor %0d read %0d times", address,
                         group_table_entry[t], group_word_reads[address]));
    end
  end
  for (int t = 0; t < group_table_count; t++) begin
    longint size;

    size = longint'(group_table_high[t] - group_table_low[t]) + 1;
    sums[group_table_entry[t]][group_table_kind[t]] += group_table_bytes[t];
    $display("MEASURE axi_table descriptor=%0d kind=%0d group=%0b bytes=%0d size=%0d",
             group_table_entry[t], group_table_kind[t], gexp_valid[group_table_entry[t]],
             group_table_bytes[t], size);
    if (group_table_bytes[t] != size)
      fail($sformatf("descriptor %0d table kind %0d: %0d bytes read, table holds %0d",
                     group_table_entry[t], group_table_kind[t], group_table_bytes[t], size));
  end

  // A group descriptor against the same descriptor alone
  for (int k = 0; k < group_axi_count; k++) begin
    int unsigned g;
    int unsigned e;

    g = group_axi_group[k];
    e = group_axi_single[k];
    for (int kind = 1; kind < 8; kind++) begin
      if (sums[e][kind] == 0 && sums[g][kind] == 0) continue;
      $display("MEASURE axi_bytes kind=%0d group_descriptor=%0d bytes=%0d %s", kind, g,
               sums[g][kind], $sformatf("single_descriptor=%0d bytes=%0d", e, sums[e][kind]));
      if (sums[e][kind] != sums[g][kind])
        fail($sformatf("table kind %0d: group descriptor %0d read %0d bytes, single %0d read %0d",
                       kind, g, sums[g][kind], e, sums[e][kind]));
    end
  end
endtask

task automatic group_check_pairs();
  /*verilator no_inline_task*/
  for (int k = 0; k < group_pair_count; k++) begin
    int unsigned d;
    int unsigned first;
    int unsigned second;

    d = group_pair_domain[k];
    first = group_pair_first[k];
    second = group_pair_second[k];
    if (u_device.u_fc.count(d) <= second) begin
      fail($sformatf("domain %0d: %0d fault collector events, the pair needs %0d", d,
                     u_device.u_fc.count(d), second + 1));
      continue;
    end
    $display("MEASURE pair domain=%0d group_verdict=%s alone_verdict=%s", d,
             u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, first)),
             u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, second)));
    if (u_device.u_fc.verdict_of(d, first) != u_device.u_fc.verdict_of(d, second))
      fail($sformatf("domain %0d: group session %s, alone %s", d,
                     u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, first)),
                     u_device.u_fc.verdict_name(u_device.u_fc.verdict_of(d, second))));
  end
endtask

task automatic group_check_load();
  /*verilator no_inline_task*/
  real load[GroupNumPhases][NumLinks];
  real ratio;

  if (!group_load_enable) return;
  for (int p = 0; p < GroupNumPhases; p++) begin
    if (group_phase_cycles[p] < 200)
      fail($sformatf("load phase %0d: steady window of %0d cycles only", p,
                     group_phase_cycles[p]));
    for (int k = 0; k < NumLinks; k++) begin
      load[p][k] = group_phase_cycles[p] == 0 ? 0.0 :
          100.0 * real'(group_phase_words[p][k]) / real'(group_phase_cycles[p]);
      $display("MEASURE load phase=%s link=%0d words=%0d cycles=%0d load=%0.1f%%",
               p == 0 ? "group" : "separate", k, group_phase_words[p][k], group_phase_cycles[p],
               load[p][k]);
    end
  end
  ratio = load[1][0] == 0.0 ? 1.0 : load[0][0] / load[1][0];
  $display("MEASURE group_host_link_ratio=%0.3f target<=%0d/%0d", ratio, group_load_num,
           group_load_den);
  if (group_phase_words[0][0] * group_load_den * group_phase_cycles[1] >
      group_phase_words[1][0] * group_load_num * group_phase_cycles[0])
    fail($sformatf("host to node 0 load %0.1f%% with the group, %0.1f%% separate, above %0d/%0d",
                   load[0][0], load[1][0], group_load_num, group_load_den));
  $display("MEASURE group_return_link_load=%0.1f%% limit=%0d%%", load[0][NumLinks-1],
           group_load_limit);
  if (group_phase_words[0][NumLinks-1] * 100 >= longint'(group_load_limit) * group_phase_cycles[0])
    fail($sformatf("node 3 to host load %0.1f%% with the group, bound %0d%%", load[0][NumLinks-1],
                   group_load_limit));
endtask

task automatic group_check_stalls();
  /*verilator no_inline_task*/
  if (!group_stall_enable) return;
  for (int d = 0; d < NumDomains; d++) begin
    if (!group_stall_done[d] || !group_shift_seen[d]) begin
      fail($sformatf("domain %0d: session %0d never ran to its release", d,
                     group_stall_phase + 1));
      continue;
    end
    $display("MEASURE group_member=%0d iso_delay=%0d patterns=%0d reseed_stall_cycles=%0d %s", d,
             u_device.iso_delay[d], group_patterns[d], group_stalls[d],
             $sformatf("first_shift=%0d", group_shift_cycle[d]));
    if (group_patterns[d] != group_load_patterns)
      fail($sformatf("domain %0d: %0d patterns in the group session, descriptor has %0d", d,
                     group_patterns[d], group_load_patterns));
    if (group_stalls[d] != 0)
      fail($sformatf("domain %0d: %0d reseed stall cycles in the group session, target 0", d,
                     group_stalls[d]));
  end
endtask

// Every LOGIC group of two or more members must have had its skew checked
task automatic group_check_skew();
  int unsigned expected;

  expected = 0;
  for (int e = 0; e < GroupMaxEntries; e++)
    if (gexp_valid[e] && gexp_kind[e] != GroupKindMemory && group_popcount(gexp_members[e]) >= 2)
      expected++;
  $display("MEASURE group_start_skew_checks=%0d exempt=%0d max=%0d bound=%0d logic_groups=%0d",
           skew_checks, skew_exempt, skew_max, GroupSkewBound, expected);
  if (skew_checks < expected)
    fail($sformatf("start skew checked for %0d groups, the program has %0d LOGIC groups",
                   skew_checks, expected));
endtask

task automatic group_finish();
  /*verilator no_inline_task*/
  if (group_checked) return;
  group_checked = 1'b1;
  for (int d = 0; d < NumDomains; d++) begin
    group_check_member(d);
    $display("MEASURE domain=%0d group_writes_applied=%0d duplicates=%0d bad_crc=%0d %s", d,
             group_applied[d].size(), group_duplicates[d], group_bad_crc[d],
             $sformatf("own_writes_in_group=%0d", group_unicast_writes[d]));
  end
  group_check_tables();
  group_check_pairs();
  group_check_load();
  group_check_stalls();
  group_check_skew();
endtask

// Checks run at the end of the first program. Every session of it has been
// reported by then.
initial begin
  wait (group_mode);
  forever begin
    @(posedge clk);
    if (por_n && u_device.u_dut.u_sched.sched_regs_prog_end_p) break;
  end
  repeat (GroupCheckDelay) @(posedge clk);
  group_finish();
end

final begin
  if (group_mode && !group_checked) $display("TEST FAILED: group checks never ran");
end
