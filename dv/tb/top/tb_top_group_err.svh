// ============================================================================
// tb_top_group_err.svh
// Group session errors, resets and review cases
// ============================================================================

// ==========================================================================
// Case kinds and settings
// ==========================================================================

localparam int unsigned GroupErrNone = 0;
localparam int unsigned GroupErrRun = 1;
localparam int unsigned GroupErrAttempt = 2;
localparam int unsigned GroupErrPower = 3;
localparam int unsigned GroupErrReset = 4;
localparam int unsigned GroupErrAbort = 5;
localparam int unsigned GroupErrStaleAck = 6;
localparam int unsigned GroupErrAbortStart = 7;

localparam int unsigned GroupResetPor = 1;
localparam int unsigned GroupResetRst = 2;
localparam int unsigned GroupResetTrst = 3;
localparam int unsigned GroupAbortPin = 0;
localparam int unsigned GroupStartSent = 0;

localparam logic [11:0] RegRespTimeout = 12'h030;
localparam logic [11:0] RegGroupStatus = 12'h0E0;
localparam logic [11:0] RegGroupLinkErrors = 12'h0E4;

localparam int unsigned GroupMaxPrograms = 256;
localparam int unsigned GroupMaxCorrupt = 16;
localparam int unsigned GroupHostLink = 4;
localparam int unsigned GroupTrailer = 8'hFF;
localparam int unsigned GroupStateRun = 3;
localparam int unsigned GroupAbortCycles = 200;
localparam int unsigned GroupStaleRuns = 24;

int unsigned group_err_kind = GroupErrNone;
int unsigned group_option   [4];

int unsigned group_programs;
logic [31:0] group_base     [GroupMaxPrograms];
int unsigned group_result   [GroupMaxPrograms];
int unsigned group_verdicts [GroupMaxPrograms] [NumDomains] [$];
int unsigned group_program_index;

// Corruptions: link, op, address or source, occurrence within the program
// given, word (GroupTrailer for the trailer) and bit
typedef struct {
  int unsigned link;
  int unsigned op;
  int unsigned select;
  int unsigned occurrence;
  int unsigned program_index;
  int unsigned word;
  int unsigned bit_index;
} group_corrupt_t;

group_corrupt_t group_corrupts[GroupMaxCorrupt];
int unsigned    group_corrupt_count;
int unsigned    group_corrupt_seen   [GroupMaxCorrupt];
bit             group_corrupt_armed  [GroupMaxCorrupt];
logic     [3:0] group_corrupt_seq    [GroupMaxCorrupt];
bit             group_corrupt_done   [GroupMaxCorrupt];

int unsigned group_drop_domain;
int unsigned group_drop_cycles;
bit          group_drop_enable;
int unsigned group_power_domain;
int unsigned group_power_cycles;
bit          group_power_enable;
int unsigned group_skip_mask;
int unsigned group_skip_verdict;
bit          group_skip_enable;
int unsigned group_resp_timeout;

function automatic bit group_err_setting(input string key, input logic [63:0] field[NumFields]);
  case (key)
    "group_error": begin
      group_err_kind = field[0];
      for (int k = 0; k < 4; k++) group_option[k] = field[k+1];
    end
    "group_program": begin
      group_base[field[0]]   = field[1][31:0];
      group_result[field[0]] = field[2];
      if (field[0] + 1 > group_programs) group_programs = field[0] + 1;
    end
    "group_verdict": group_verdicts[field[0]][field[1]].push_back(field[2]);
    "group_corrupt": begin
      group_corrupts[group_corrupt_count] = '{
          link: field[0],
          op: field[1],
          select: field[2],
          occurrence: field[3] & 8'hFF,
          program_index: field[3] >> 8,
          word: field[4],
          bit_index: field[5]
      };
      group_corrupt_count++;
    end
    "group_drop": begin
      group_drop_enable = 1'b1;
      group_drop_domain = field[0];
      group_drop_cycles = field[1];
    end
    "group_power_off": begin
      group_power_enable = 1'b1;
      group_power_domain = field[0];
      group_power_cycles = field[1];
    end
    "group_skip_order": begin
      group_skip_enable  = 1'b1;
      group_skip_mask    = field[0];
      group_skip_verdict = field[1];
    end
    "iso_delay":    u_device.iso_delay[field[0]] = field[1];
    "resp_timeout": group_resp_timeout = field[0];
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ==========================================================================
// Group requests on the host link
// ==========================================================================

// A group header whose seq lies behind the next one after the newest sent is
// a resend. A request failed without a send still takes a seq, so a header
// ahead of it is a first send. The monitor restarts with every reset, as the
// host's numbering does.
bit          group_seq_known;
logic  [3:0] group_seq_next;
int unsigned group_first_sends;
int unsigned group_resends;
int unsigned group_gsyncs;
int unsigned group_starts;
int unsigned group_start_resends;
bit          group_start_open;
bit          group_start_sent;
longint      group_fail_cycle;
int unsigned group_gsyncs_after_fail;
bit          group_gsync_first_armed;
bit [NumDomains-1:0] group_gsync_member_armed;
int unsigned group_gsync_checks;

task automatic group_watch_requests();
  /*verilator no_inline_task*/
  pkt_hdr_t header;
  bit       first;

  if (!(por_n && rst_n)) begin
    group_seq_known = 1'b0;
    group_start_open = 1'b0;
  end else if (link_flit[0].valid) begin
    header = pkt_hdr_t'(link_flit[0].data);
    if (link_flit[0].sop && is_group_op(header.op)) begin
      first = !group_seq_known || 4'(header.seq - group_seq_next) < 4'd8;
      if (first) group_seq_next = header.seq + 4'd1;
      else group_resends++;
      group_seq_known = 1'b1;
      if (header.op == OP_GWRITE && header.addr == EpCtrl) begin
        if (first) group_starts++;
        else group_start_resends++;
        group_start_open = first;
      end
      if (first) begin
        group_first_sends++;
        if (header.op == OP_GSYNC) begin
          group_gsyncs++;
          if (group_fail_cycle != 0) group_gsyncs_after_fail++;
          $display("group: GSYNC seq %0d mask %04b at cycle %0d", header.seq, header.dst, cycle);
        end
        if (group_gsync_first_armed) begin
          group_gsync_first_armed = 1'b0;
          group_gsync_checks++;
          if (header.op != OP_GSYNC)
            fail($sformatf("first group request after the reset has opcode %0d, not GSYNC",
                           header.op));
        end
        for (int d = 0; d < NumDomains; d++) begin
          if (group_gsync_member_armed[d] && header.dst[d]) begin
            group_gsync_member_armed[d] = 1'b0;
            group_gsync_checks++;
            if (header.op != OP_GSYNC)
              fail($sformatf(
                   "first group request to member %0d after its power returned is not a GSYNC",
                   d));
          end
        end

        // Requests to corrupt are picked among the first sends
        for (int e = 0; e < group_corrupt_count; e++) begin
          if (group_corrupts[e].link >= GroupHostLink) continue;
          if (group_program_index != group_corrupts[e].program_index) continue;
          if (int'(header.op) != group_corrupts[e].op) continue;
          if (header.op == OP_GWRITE && int'(header.addr) != group_corrupts[e].select) continue;
          group_corrupt_seen[e]++;
          if (group_corrupt_seen[e] == group_corrupts[e].occurrence) begin
            group_corrupt_armed[e] = 1'b1;
            group_corrupt_seq[e]   = header.seq;
          end
        end
      end
    end else if (group_start_open && link_flit[0].eop) begin
      group_start_open = 1'b0;
      group_start_sent = 1'b1;
    end
  end
endtask

// ==========================================================================
// Responses on the return link
// ==========================================================================

int unsigned group_nacks    [NumDomains];
int unsigned group_statuses [NumDomains];
logic  [3:0] group_gack     [NumDomains];
bit          group_gack_seen[NumDomains];
logic  [3:0] group_nack_gack[NumDomains];
int unsigned group_resp_seen[GroupMaxCorrupt];

task automatic group_watch_responses();
  /*verilator no_inline_task*/
  pkt_hdr_t   header;
  resp_addr_t response_addr;

  if (por_n && rst_n && link_flit[4].valid && link_flit[4].sop) begin
    header = pkt_hdr_t'(link_flit[4].data);
    response_addr = resp_addr_t'(header.addr);
    if (header.src < NumDomains && (header.op == OP_STATUS || header.op == OP_NACK)) begin
      group_gack[header.src] = response_addr.gack;
      group_gack_seen[header.src] = 1'b1;
      if (header.op == OP_NACK) begin
        group_nacks[header.src]++;
        group_nack_gack[header.src] = response_addr.gack;
      end else begin
        group_statuses[header.src]++;
      end

      // Responses to corrupt are counted from the first group START of their program
      for (int e = 0; e < group_corrupt_count; e++) begin
        if (group_corrupts[e].link != GroupHostLink || group_starts == 0) continue;
        if (group_program_index != group_corrupts[e].program_index) continue;
        if (int'(header.op) != group_corrupts[e].op || header.src != group_corrupts[e].select)
          continue;
        group_resp_seen[e]++;
        if (group_resp_seen[e] == group_corrupts[e].occurrence) group_corrupt_armed[e] = 1'b1;
      end
    end
  end
endtask

// ==========================================================================
// Link forces
// ==========================================================================

// A word is corrupted or dropped on the input port of the node or of the
// host, for one cycle, at the falling edge before the register takes it. The
// driving register must not see the force.
bit          group_forced      [GroupHostLink+1];
ring_flit_t  group_forced_value[GroupHostLink+1];
bit          group_in_target   [GroupHostLink+1];
int unsigned group_target      [GroupHostLink+1];
int unsigned group_word        [GroupHostLink+1];
bit          group_in_drop;
longint      group_drop_until;
int unsigned group_dropped;
int unsigned group_flips;

// The forced value is held in a static variable, because force keeps the
// expression alive until the release
task automatic group_force(input int unsigned link);
  /*verilator no_inline_task*/
  case (link)
    0: force u_device.u_dut.g_domain[0].u_domain.u_node.ring_in_flit = group_forced_value[0];
    1: force u_device.u_dut.g_domain[1].u_domain.u_node.ring_in_flit = group_forced_value[1];
    2: force u_device.u_dut.g_domain[2].u_domain.u_node.ring_in_flit = group_forced_value[2];
    3: force u_device.u_dut.g_domain[3].u_domain.u_node.ring_in_flit = group_forced_value[3];
    default: force u_device.u_dut.u_host.ring_host_flit = group_forced_value[GroupHostLink];
  endcase
endtask

task automatic group_release(input int unsigned link);
  /*verilator no_inline_task*/
  case (link)
    0: release u_device.u_dut.g_domain[0].u_domain.u_node.ring_in_flit;
    1: release u_device.u_dut.g_domain[1].u_domain.u_node.ring_in_flit;
    2: release u_device.u_dut.g_domain[2].u_domain.u_node.ring_in_flit;
    3: release u_device.u_dut.g_domain[3].u_domain.u_node.ring_in_flit;
    default: release u_device.u_dut.u_host.ring_host_flit;
  endcase
endtask

// Packet on a link that an armed corruption waits for
function automatic int group_match(input int unsigned link, input pkt_hdr_t header);
  for (int e = 0; e < group_corrupt_count; e++) begin
    if (group_corrupts[e].link != link || !group_corrupt_armed[e] || group_corrupt_done[e])
      continue;
    if (int'(header.op) != group_corrupts[e].op) continue;
    if (link < GroupHostLink && header.seq != group_corrupt_seq[e]) continue;
    if (link == GroupHostLink && header.src != group_corrupts[e].select) continue;
    return e;
  end
  return -1;
endfunction

// The monitors run first, so that a packet picked on link 0 or on the return
// link can be corrupted in the same cycle
always @(negedge clk) begin
  ring_flit_t flit;
  ring_flit_t original;
  pkt_hdr_t   header;
  int         e;
  bit         want;

  for (int n = 0; n <= GroupHostLink; n++) begin
    if (group_forced[n]) begin
      if (link_flit[n] == group_forced_value[n] && group_forced_value[n].valid)
        fail($sformatf("group: the force on link %0d reached the driving register", n));
      group_release(n);
      group_forced[n] = 1'b0;
    end
  end
  group_watch_requests();
  group_watch_responses();

  if (!(por_n && rst_n)) begin
    for (int n = 0; n <= GroupHostLink; n++) group_in_target[n] = 1'b0;
    group_in_drop = 1'b0;
  end else begin
    for (int n = 0; n <= GroupHostLink; n++) begin
      original = link_flit[n];
      flit = original;
      want = 1'b0;
      if (original.valid && original.sop) begin
        header = pkt_hdr_t'(original.data);
        e = group_match(n, header);
        group_in_target[n] = e >= 0;
        group_target[n] = e >= 0 ? e : 0;
        group_word[n] = 0;
        if (n == GroupHostLink) begin
          group_in_drop = group_drop_enable && header.op == OP_STATUS &&
              header.src == group_drop_domain && cycle < group_drop_until;
          if (group_in_drop) group_dropped++;
        end
      end else if (original.valid) begin
        group_word[n]++;
      end

      if (original.valid && group_in_target[n]) begin
        e = group_target[n];
        if ((original.eop && group_corrupts[e].word == GroupTrailer) ||
            (!original.eop && group_word[n] == group_corrupts[e].word)) begin
          flit.data[group_corrupts[e].bit_index] = ~flit.data[group_corrupts[e].bit_index];
          group_corrupt_done[e] = 1'b1;
          group_in_target[n] = 1'b0;
          group_flips++;
          want = 1'b1;
          $display("group: corruption %0d, link %0d word %0d bit %0d at cycle %0d", e, n,
                   group_word[n], group_corrupts[e].bit_index, cycle);
        end
      end
      if (n == GroupHostLink && original.valid && group_in_drop) begin
        flit = '0;
        want = 1'b1;
      end
      if (original.valid && original.eop) begin
        group_in_target[n] = 1'b0;
        if (n == GroupHostLink) group_in_drop = 1'b0;
      end

      if (want) begin
        group_forced_value[n] = flit;
        group_forced[n] = 1'b1;
        group_force(n);
      end
    end
  end
end

// ==========================================================================
// Abort lines against START arrivals
// ==========================================================================

// From the abort until the next program, no member may receive the group
// START or be isolated again once its own abort line has fallen.
bit                  group_abort_watch;
bit [NumDomains-1:0] group_abort_rose;
bit [NumDomains-1:0] group_abort_fell;
bit [NumDomains-1:0] group_abort_q;
int unsigned         group_late_starts;

always @(negedge clk) begin
  pkt_hdr_t header;

  for (int d = 0; d < NumDomains; d++) begin
    if (group_abort_watch && por_n && rst_n) begin
      if (rep_ep_abort(d) && !group_abort_q[d]) group_abort_rose[d] = 1'b1;
      if (!rep_ep_abort(d) && group_abort_q[d]) group_abort_fell[d] = 1'b1;
      if (group_abort_fell[d]) begin
        header = pkt_hdr_t'(link_flit[d].data);
        if (link_flit[d].valid && link_flit[d].sop && header.op == OP_GWRITE &&
            header.addr == EpCtrl && header.dst[d]) begin
          group_late_starts++;
          fail($sformatf("group START reached node %0d after its abort line fell", d));
        end
        if (u_device.dom_iso_req[d] && !iso_req_q[d])
          fail($sformatf("domain %0d isolated again after its abort line fell", d));
      end
    end
    group_abort_q[d] = rep_ep_abort(d);
  end
end

// ==========================================================================
// Programs
// ==========================================================================

task automatic group_start(input int unsigned p);
  /*verilator no_inline_task*/
  group_program_index = p;
  if (p != 0) u_device.u_apb.write(RegBaseKeyOff, group_base[p]);
  $display("group: program %0d at 0x%08h started at cycle %0d", p, group_base[p], cycle);
  pulse_key_off();
endtask

// Events of one program against the model, domain by domain, then the result
task automatic group_check_program(input int unsigned p, input bit last);
  /*verilator no_inline_task*/
  logic        [31:0] data;
  int unsigned        expected;
  int unsigned        member;
  int unsigned        index;

  for (int d = 0; d < NumDomains; d++) begin
    expected = group_verdicts[p][d].size();
    if (u_device.u_fc.count(d) != expected)
      fail($sformatf("program %0d: domain %0d has %0d events, model %0d", p, d,
                     u_device.u_fc.count(d), expected));
    for (int i = 0; i < expected && i < u_device.u_fc.count(d); i++) begin
      if (u_device.u_fc.verdict_of(d, i) != group_verdicts[p][d][i])
        fail($sformatf(
             "program %0d: domain %0d session %0d verdict %s, model %s",
             p,
             d,
             i,
             u_device.u_fc.verdict_name(
                 u_device.u_fc.verdict_of(d, i)
             ),
             u_device.u_fc.verdict_name(
                 group_verdicts[p][d][i]
             )
             ));
    end
  end

  // A skipped group reports once per member, in member order
  if (group_skip_enable && p == 0) begin
    index = 0;
    for (member = 0; member < NumDomains; member++) begin
      if (!group_skip_mask[member]) continue;
      if (index >= u_device.u_fc.events.size()) begin
        fail("skipped group: fewer events than members");
        break;
      end
      if (u_device.u_fc.events[index].domain != member ||
          u_device.u_fc.events[index].verdict != group_skip_verdict)
        fail($sformatf(
             "skipped group: event %0d is domain %0d %s, expected domain %0d %s",
             index,
             u_device.u_fc.events[index].domain,
             u_device.u_fc.verdict_name(
                 u_device.u_fc.events[index].verdict
             ),
             member,
             u_device.u_fc.verdict_name(
                 group_skip_verdict
             )
             ));
      index++;
    end
  end

  u_device.u_apb.read(RegStatus, data);
  if ((data & StatusBusy) || ((data >> ProgResultLsb) & 7) != group_result[p])
    fail($sformatf("program %0d: STATUS 0x%08h, expected idle with PROG_RESULT %0d", p, data,
                   group_result[p]));
  if (!last) clear_program_end();
endtask

task automatic group_run_program(input int unsigned p);
  /*verilator no_inline_task*/
  group_start(p);
  wait_program_end(watchdog_cycles);
  repeat (50) @(posedge clk);
  group_check_program(p, p + 1 == group_programs);
endtask

// ==========================================================================
// Stimulus
// ==========================================================================

task automatic group_power_off();
  /*verilator no_inline_task*/
  @(negedge clk);
  u_device.dom_pwr_on[group_power_domain] = 1'b0;
  $display("group: domain %0d power off at cycle %0d", group_power_domain, cycle);
  repeat (group_power_cycles) @(posedge clk);
  @(negedge clk);
  u_device.dom_pwr_on[group_power_domain] = 1'b1;
  $display("group: domain %0d power on at cycle %0d", group_power_domain, cycle);
endtask

// INJECT armed for the next GWRITE to the member mask in mid-session
task automatic group_arm_inject();
  /*verilator no_inline_task*/
  int unsigned d;

  d = group_option[0];
  wait_isolated(NumDomains'(1) << d, "group member");
  while (gen_domain_patterns(d) < group_option[1]) @(posedge clk);
  u_device.u_apb.write(RegInject, 32'h1 | (32'(OP_GWRITE) << 4) | (group_option[2] << 8));
  group_fail_cycle = cycle;
  $display("group: CRC error armed for mask %04b at cycle %0d", group_option[2], cycle);
endtask

task automatic group_power_glitch();
  /*verilator no_inline_task*/
  int unsigned d;
  int unsigned resets;

  d = group_option[0];
  wait_isolated(NumDomains'(1) << d, "group member");
  while (gen_domain_patterns(d) < group_option[1]) @(posedge clk);
  wait_mid_shift(d, "group power loss");
  resets = u_device.responder_resets[d];
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b0;
  $display("group: member %0d power off at cycle %0d, pattern %0d", d, cycle,
           gen_domain_patterns(d));
  for (int k = 0; k < group_option[2]; k++) begin
    @(posedge clk);
    if (!u_device.dom_iso_req[d]) fail("group power loss: iso_req fell while the member was off");
  end
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b1;
  group_gsync_member_armed[d] = 1'b1;
  $display("group: member %0d power on at cycle %0d", d, cycle);
  wait (!u_device.dom_iso_req[d]);
  if (u_device.responder_resets[d] == resets)
    fail("group power loss: member released with no domain reset after the power returned");
endtask

task automatic group_abort_mid();
  /*verilator no_inline_task*/
  int unsigned d;

  d = group_option[1];
  wait_isolated(NumDomains'(1) << d, "group member");
  while (gen_domain_patterns(d) < group_option[2]) @(posedge clk);
  wait_mid_shift(d, "group abort");
  $display("group: abort mid-shift of member %0d pattern %0d at cycle %0d", d,
           gen_domain_patterns(d), cycle);
  group_abort_watch = 1'b1;
  if (group_option[0] == GroupAbortPin) begin
    u_device.abort_req <= 1'b1;
    repeat (GroupAbortCycles) @(posedge clk);
    u_device.abort_req <= 1'b0;
  end else begin
    u_device.u_apb.write(RegCtrl, CtrlSwAbort);
  end
endtask

// abort_req in the cycle after the START trailer, or at the header of its resend
task automatic group_abort_at_start();
  /*verilator no_inline_task*/
  if (group_option[0] == GroupStartSent) begin
    wait (group_start_sent);
    @(posedge clk);
    $display("group: START sent, abort_req raised at cycle %0d", cycle);
  end else begin
    wait (group_start_resends != 0);
    $display("group: START resent, abort_req raised at cycle %0d", cycle);
  end
  group_abort_watch = 1'b1;
  u_device.abort_req <= 1'b1;
  repeat (GroupAbortCycles) @(posedge clk);
  @(negedge clk);
  u_device.abort_req = 1'b0;
endtask

// ==========================================================================
// Own channel error before the group START
// ==========================================================================

// +group_leave_start=D holds the group START, as a session context in its
// setup step would, until the first completion on member D's own channel has
// come and been held back. The completion is then given with link_error one
// cycle before the hold is released, so the member leaves through its own
// abort path in the cycle before the START is formed. STATUS_TIMEOUT is
// shortened so that a status poll is out during the group setup. The group
// context's state START is code 4.
localparam int unsigned GroupLeaveStatusTimeout = 8;

bit          group_leave_armed;
bit          group_leave_held;
bit          group_leave_given;
bit          group_leave_forced;
bit          group_leave_hold_forced;
bit          group_leave_late;
int unsigned group_leave_domain;
logic        group_leave_valid;
chan_cpl_t   group_leave_cpl;

task automatic group_leave_setup();
  if ($value$plusargs("group_leave_start=%d", group_leave_domain)) begin
    group_leave_armed = 1'b1;
    u_device.u_apb.write(RegStatusTimeout, GroupLeaveStatusTimeout);
  end
  if ($value$plusargs("group_leave_after_start=%d", group_leave_domain)) begin
    group_leave_armed = 1'b1;
    group_leave_late  = 1'b1;
    u_device.u_apb.write(RegStatusTimeout, GroupLeaveStatusTimeout);
  end
endtask

// Netlist runs have no scheduler internals, and the check at the end then fails
`ifndef JLB_GATE_LEVEL
task automatic group_leave_force();
  case (group_leave_domain)
    0: begin
      force u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl_valid = group_leave_valid;
      force u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl = group_leave_cpl;
    end
    1: begin
      force u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl_valid = group_leave_valid;
      force u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl = group_leave_cpl;
    end
    2: begin
      force u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl_valid = group_leave_valid;
      force u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl = group_leave_cpl;
    end
    default: begin
      force u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl_valid = group_leave_valid;
      force u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl = group_leave_cpl;
    end
  endcase
  group_leave_forced = 1'b1;
endtask

task automatic group_leave_release();
  case (group_leave_domain)
    0: begin
      release u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl_valid;
      release u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl;
    end
    1: begin
      release u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl_valid;
      release u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl;
    end
    2: begin
      release u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl_valid;
      release u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl;
    end
    default: begin
      release u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl_valid;
      release u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl;
    end
  endcase
  group_leave_forced = 1'b0;
endtask

function automatic bit group_leave_cpl_valid();
  case (group_leave_domain)
    0: return u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl_valid;
    1: return u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl_valid;
    2: return u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl_valid;
    default: return u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl_valid;
  endcase
endfunction

function automatic chan_cpl_t group_leave_cpl_now();
  case (group_leave_domain)
    0: return u_device.u_dut.u_sched.g_ctx[0].u_ctx.host_ctx_cpl;
    1: return u_device.u_dut.u_sched.g_ctx[1].u_ctx.host_ctx_cpl;
    2: return u_device.u_dut.u_sched.g_ctx[2].u_ctx.host_ctx_cpl;
    default: return u_device.u_dut.u_sched.g_ctx[3].u_ctx.host_ctx_cpl;
  endcase
endfunction

always @(negedge clk) begin
  if (group_leave_forced) group_leave_release();
  if (group_leave_given && group_leave_hold_forced) begin
    release u_device.u_dut.u_sched.u_group.sched_group_start_hold;
    group_leave_hold_forced = 1'b0;
    $display("group: START hold released at cycle %0d", cycle);
  end
  if (group_leave_armed && !group_leave_late && por_n && rst_n) begin
    if (!group_leave_hold_forced && !group_leave_given) begin
      force u_device.u_dut.u_sched.u_group.sched_group_start_hold = 1'b1;
      group_leave_hold_forced = 1'b1;
    end
    if (!group_leave_held && group_leave_cpl_valid()) begin
      group_leave_cpl   = group_leave_cpl_now();
      group_leave_valid = 1'b0;
      group_leave_held  = 1'b1;
      group_leave_force();
      $display("group: completion of member %0d held at cycle %0d", group_leave_domain, cycle);
    end else if (group_leave_held && int'(u_device.u_dut.u_sched.u_group.state_q) == 4) begin
      group_leave_cpl.link_error = 1'b1;
      group_leave_valid = 1'b1;
      group_leave_armed = 1'b0;
      group_leave_given = 1'b1;
      group_leave_force();
      $display("group: completion of member %0d given with link_error at cycle %0d",
               group_leave_domain, cycle);
    end
  end
  group_late_step();
end

// ==========================================================================
// Own channel error after the group START
// ==========================================================================

// +group_leave_after_start=D lets the group START be formed with member D in
// its mask, and gives member D's first own-channel completion with link_error
// in the cycle after the first START beat leaves the group context. A
// completion that comes earlier is held back until then. The START then meets
// D's abort line on its way to D's endpoint.
bit          group_late_beat_open;
bit          group_late_formed;
longint      group_late_formed_cycle;
bit          group_late_named;
bit          group_late_in_start;
bit          group_late_abort_q;
longint      group_late_abort_cycle;
longint      group_late_trailer_cycle;
int unsigned group_late_start_arrivals;
int unsigned group_late_start_unaborted;
int unsigned group_late_iso_rises;
int unsigned group_late_events;
bit          group_late_watch;
int unsigned group_late_gos;
logic  [3:0] group_late_go_seq;
bit    [3:0] group_late_go_masks;

task automatic group_late_give();
  /*verilator no_inline_task*/
  group_leave_cpl.link_error = 1'b1;
  group_leave_valid = 1'b1;
  group_leave_armed = 1'b0;
  group_leave_given = 1'b1;
  group_late_events = u_device.u_fc.count(group_leave_domain);
  group_late_watch  = 1'b1;
  group_leave_force();
  $display("group: completion of member %0d given with link_error at cycle %0d",
           group_leave_domain, cycle);
endtask

// Called from the block above, so that its forces follow that block's release
task automatic group_late_step();
  /*verilator no_inline_task*/
  chan_cmd_t   command;
  pkt_hdr_t    header;
  int unsigned d;

  d = group_leave_domain;
  if (!(group_leave_late && por_n && rst_n)) return;

  // Own completion, held until the cycle after the START is formed
  if (group_leave_armed) begin
    if (!group_leave_held && group_leave_cpl_valid()) begin
      group_leave_cpl = group_leave_cpl_now();
      group_leave_held = 1'b1;
      if (group_late_formed) begin
        group_late_give();
      end else begin
        group_leave_valid = 1'b0;
        group_leave_force();
        $display("group: completion of member %0d held at cycle %0d", d, cycle);
      end
    end else if (group_leave_held && group_late_formed) begin
      group_late_give();
    end
  end

  // First START beat out of the group context, taken at the next edge
  if (u_device.u_dut.u_sched.u_group.group_host_req_valid &&
      u_device.u_dut.u_sched.u_group.host_group_req_ready) begin
    command = chan_cmd_t'(u_device.u_dut.u_sched.u_group.group_host_req_data);
    if (!group_late_beat_open && command.addr == EpCtrl && !group_late_formed) begin
      group_late_formed = 1'b1;
      group_late_formed_cycle = cycle;
      group_late_named = command.dst[d];
      $display("group: START formed for mask %04b at cycle %0d", command.dst, cycle);
    end
    group_late_beat_open = !u_device.u_dut.u_sched.u_group.group_host_req_last;
  end

  // D's abort line at the trailer of every START that reaches node D
  if (rep_ep_abort(d) && !group_late_abort_q && group_late_abort_cycle == 0)
    group_late_abort_cycle = cycle;
  group_late_abort_q = rep_ep_abort(d);
  if (group_late_watch && u_device.u_fc.count(d) != group_late_events) group_late_watch = 1'b0;
  header = pkt_hdr_t'(link_flit[d].data);
  if (group_program_index == 0 && link_flit[d].valid) begin
    if (link_flit[d].sop)
      group_late_in_start = header.op == OP_GWRITE && header.addr == EpCtrl && header.dst[d];
    if (group_late_in_start && link_flit[d].eop) begin
      group_late_in_start = 1'b0;
      group_late_start_arrivals++;
      if (group_late_trailer_cycle == 0) group_late_trailer_cycle = cycle;
      if (!rep_ep_abort(d) || u_device.dom_iso_req[d]) group_late_start_unaborted++;
      $display("group: START trailer at node %0d, abort line %0b, iso_req %0b, cycle %0d", d,
               rep_ep_abort(d), u_device.dom_iso_req[d], cycle);
    end
  end
  if (group_late_watch && u_device.dom_iso_req[d] && !iso_req_q[d]) group_late_iso_rises++;

  // GO first sends on the host link
  header = pkt_hdr_t'(link_flit[0].data);
  if (group_program_index == 0 && link_flit[0].valid && link_flit[0].sop &&
      header.op == OP_GWRITE && header.addr == EpGo &&
      (group_late_gos == 0 || header.seq != group_late_go_seq)) begin
    group_late_gos++;
    group_late_go_seq = header.seq;
    group_late_go_masks |= header.dst;
    $display("group: GO to mask %04b at cycle %0d", header.dst, cycle);
  end
endtask

task automatic group_late_finish();
  /*verilator no_inline_task*/
  int unsigned d;

  d = group_leave_domain;
  if (!group_late_formed) fail("no group START was formed");
  else if (!group_late_named) fail($sformatf("the group START does not name member %0d", d));
  if (group_late_start_arrivals == 0) fail($sformatf("no group START reached node %0d", d));
  if (group_late_start_unaborted != 0)
    fail($sformatf("%0d group START trailers at node %0d with its abort line low or isolated",
                   group_late_start_unaborted, d));
  if (group_late_iso_rises != 0)
    fail($sformatf("domain %0d isolated after it left the group", d));
  if (group_late_watch) fail($sformatf("member %0d never reported after it left", d));
  if (group_late_gos != 1) fail($sformatf("%0d GOs sent, expected one", group_late_gos));
  if (group_late_go_masks[d])
    fail($sformatf("GO mask %04b names member %0d", group_late_go_masks, d));
  $display("MEASURE group_leave_after_start formed=%0d abort_rose=%0d start_trailer=%0d %s",
           group_late_formed_cycle, group_late_abort_cycle, group_late_trailer_cycle,
           $sformatf("start_arrivals=%0d gos=%0d go_mask=%04b", group_late_start_arrivals,
                     group_late_gos, group_late_go_masks));
endtask
`endif

// ==========================================================================
// Flows
// ==========================================================================

task automatic group_setup();
  /*verilator no_inline_task*/
  program_registers();
  if (group_resp_timeout != 0) u_device.u_apb.write(RegRespTimeout, group_resp_timeout);
  group_leave_setup();
  group_drop_until = 0;
endtask

task automatic group_run_all();
  /*verilator no_inline_task*/
  for (int p = 0; p < group_programs; p++) begin
    if (p == 0) begin
      fork
        if (group_power_enable) group_power_off();
        if (group_err_kind == GroupErrAttempt) group_arm_inject();
        if (group_err_kind == GroupErrPower) group_power_glitch();
        if (group_err_kind == GroupErrAbort) group_abort_mid();
        if (group_err_kind == GroupErrAbortStart) group_abort_at_start();
        if (group_drop_enable) begin
          wait (group_starts != 0);
          group_drop_until = cycle + group_drop_cycles;
        end
      join_none
      if (group_power_enable) repeat (10) @(posedge clk);
    end else begin
      wait (!u_device.abort_req);
      if (group_abort_watch) begin
        if ((group_abort_rose & group_abort_fell) != group_abort_rose || group_abort_rose == '0)
          fail($sformatf("abort lines rose %04b and fell %04b", group_abort_rose,
                         group_abort_fell));
        group_abort_watch = 1'b0;
      end
    end
    group_run_program(p);
  end
endtask

// One reset alone in mid-session, an APB read in the first cycle after it,
// then a new program
task automatic group_reset_case();
  /*verilator no_inline_task*/
  int unsigned         reset_counts[NumDomains];
  int unsigned         d;
  logic         [31:0] data;
  logic         [79:0] captured;
  logic                tdo;
  longint              start;
  bit                  cleared;
  string               name;

  d = group_option[1];
  cleared = group_option[0] != GroupResetTrst;
  group_setup();
  case (group_option[0])
    GroupResetPor: begin
      name = "por_n";
      resets_kind = ResetsPor;
    end
    GroupResetRst: begin
      name = "rst_n";
      resets_kind = ResetsRst;
    end
    default: begin
      name = "trst_n";
      resets_kind = ResetsTrst;
    end
  endcase

  group_start(0);
  wait_isolated(NumDomains'(1) << d, "group member");
  while (gen_domain_patterns(d) < group_option[2]) @(posedge clk);
  wait_mid_shift(d, name);
  for (int k = 0; k < NumDomains; k++) reset_counts[k] = u_device.responder_resets[k];
  resets_iso_at_assert = u_device.dom_iso_req;
  resets_repair_at_assert = u_device.dom_repair_done;
  resets_domain = d;
  @(negedge clk);
  $display("group: %s asserted at cycle %0d, member %0d pattern %0d", name, cycle, d,
           gen_domain_patterns(d));
  resets_active = 1'b1;
  case (group_option[0])
    GroupResetPor: por_n = 1'b0;
    GroupResetRst: rst_n = 1'b0;
    default: trst_n = 1'b0;
  endcase
  repeat (group_option[3]) @(posedge clk);
  @(negedge clk);
  case (group_option[0])
    GroupResetPor: por_n = 1'b1;
    GroupResetRst: rst_n = 1'b1;
    default: trst_n = 1'b1;
  endcase
  resets_active = 1'b0;
  if (cleared) begin
    sync_armed = '1;
    group_gsync_first_armed = 1'b1;
  end

  // First cycle after the release
  start = cycle;
  u_device.u_apb.read(RegGroupStatus, data);
  $display("MEASURE first_apb_read_cycles=%0d group_status=0x%08h", cycle - start, data);
  if (cycle - start > (cleared ? 1 + SyncWaitStates : 1))
    fail($sformatf("first APB read after the release took %0d cycles", cycle - start));
  if (cleared && data != '0)
    fail($sformatf("GROUP_STATUS 0x%08h after %s, expected 0", data, name));
  if (!cleared && (!data[0] || data[3:1] != GroupStateRun || data[7:4] != resets_iso_at_assert ||
                   data[11:8] != resets_iso_at_assert))
    fail($sformatf("GROUP_STATUS 0x%08h after trst_n, expected a running group of %04b", data,
                   resets_iso_at_assert));
  u_device.u_apb.read(RegGroupLinkErrors, data);
  if (data != '0) fail($sformatf("GROUP_LINK_ERRORS 0x%08h after %s", data, name));

  if (group_option[0] == GroupResetPor) begin
    for (int k = 0; k < NumDomains; k++) if (resets_iso_at_assert[k]) session_index[k]--;
  end
  if (group_option[0] == GroupResetRst) expect_recovery(resets_iso_at_assert, reset_counts, name);

  if (cleared) begin
    if (u_device.u_fc.events.size() != 0)
      fail($sformatf("%0d fault collector events for sessions cut by %s",
                     u_device.u_fc.events.size(), name));
    group_setup();
  end else begin
    u_device.u_jtag.step(1'b0, 1'b0, tdo);
    u_device.u_jtag.shift_dr(32, '0, captured);
    if (captured[31:0] != IdCode)
      fail($sformatf("first DR scan after trst_n gives 0x%08h, not IDCODE", captured[31:0]));
    wait_program_end(watchdog_cycles);
    repeat (50) @(posedge clk);
    group_check_program(0, 1'b0);
  end
  group_run_program(1);
  // A member with no fail entry to drain and no status poll gets no packet of
  // its own, so only the endpoints that got one are checked for SYNC first.
  // trst_n leaves the ring running, so it arms no endpoint.
  if (cleared && (sync_armed & sync_seen) == '0)
    fail($sformatf("no packet to any endpoint after %s", name));
endtask

// BR-1: at least two {0,1} programs, and more until the acknowledgement held
// by members 2 and 3 is 2 to 4 ahead of the next group seq, then the {2,3}
// session whose GSYNC is corrupted at one member
task automatic group_stale_ack_case();
  /*verilator no_inline_task*/
  logic        [3:0] held;
  logic        [3:0] offset;
  int unsigned       runs;
  int unsigned       member;
  int unsigned       nacks;
  int unsigned       resends;

  member = group_option[0];
  group_run_program(0);
  if (!group_gack_seen[2] || !group_gack_seen[3] || group_gack[2] != group_gack[3])
    fail($sformatf("BR-1: members 2 and 3 hold acknowledgements %0d and %0d", group_gack[2],
                   group_gack[3]));
  held = group_gack[member];
  runs = 0;
  forever begin
    offset = held - group_seq_next;
    if (runs >= 2 && offset >= 2 && offset <= 4) break;
    if (runs == GroupStaleRuns) begin
      fail($sformatf("BR-1: held acknowledgement %0d never 2 to 4 ahead of the next seq", held));
      break;
    end
    group_run_program(1 + ($urandom % 2));
    runs++;
  end
  $display("MEASURE br1_held_ack=%0d next_gsync=%0d offset=%0d runs_of_01=%0d", held,
           group_seq_next, offset, runs);
  nacks = group_nacks[member];
  resends = group_resends;
  group_run_program(3);
  if (group_nacks[member] == nacks) fail("BR-1: the corrupted GSYNC got no NACK");
  else if (group_nack_gack[member] != held)
    fail($sformatf("BR-1: NACK of member %0d carries group ack %0d, held %0d", member,
                   group_nack_gack[member], held));
  if (group_resends == resends) fail("BR-1: the GSYNC was never resent");
endtask

// ==========================================================================
// Checks at the end
// ==========================================================================

task automatic group_err_finish();
  /*verilator no_inline_task*/
  logic        [31:0] data;
  int unsigned        requests;

  requests = 0;
  for (int e = 0; e < group_corrupt_count; e++) begin
    if (group_corrupts[e].link < GroupHostLink) requests++;
    if (!group_corrupt_done[e]) fail($sformatf("corruption %0d never applied", e));
    else if (group_corrupts[e].link < GroupHostLink && group_nacks[group_corrupts[e].link] == 0)
      fail($sformatf("corruption %0d at node %0d: no NACK from that member", e,
                     group_corrupts[e].link));
  end

  // A corrupted request must be resent. A lost STATUS can be superseded.
  if (requests != 0 && group_resends == 0) fail("no group request was resent");
  if (group_drop_enable) begin
    if (group_dropped == 0) fail("no STATUS was dropped");
    if (group_resends == 0) fail("no group request was resent after the lost STATUS");
  end
  if (group_err_kind == GroupErrAttempt) begin
    u_device.u_apb.read(RegGroupLinkErrors, data);
    if (data[7:0] != 1) fail($sformatf("GROUP_LINK_ERRORS 0x%08h, expected 1", data));
    u_device.u_apb.read(RegLinkErrors, data);
    if (data != '0) fail($sformatf("LINK_ERRORS 0x%08h after a group link error", data));
    u_device.u_apb.read(RegInject, data);
    if (data[0]) fail("INJECT.ARM still set: no CRC error was injected");
    if (group_gsyncs_after_fail == 0) fail("no GSYNC after the group link error");
  end
  if (group_err_kind == GroupErrPower && group_gsync_member_armed != '0)
    fail("no group request reached the member after its power returned");
  if (group_err_kind == GroupErrAbortStart && group_option[0] != GroupStartSent &&
      group_start_resends == 0)
    fail("the group START was never resent");
  if (group_leave_armed && !group_leave_late)
    fail("the own channel error was not given before the group START");
  if (group_leave_armed && group_leave_late)
    fail("the own channel error was not given after the group START");
`ifndef JLB_GATE_LEVEL
  if (group_leave_late) group_late_finish();
`endif
  u_device.u_apb.read(RegGroupStatus, data);
  if (data[0]) fail($sformatf("GROUP_STATUS 0x%08h at the end, group context active", data));
  $display("MEASURE group_first_sends=%0d resends=%0d gsyncs=%0d flips=%0d dropped=%0d %s",
           group_first_sends, group_resends, group_gsyncs, group_flips, group_dropped,
           $sformatf("nacks=%0d/%0d/%0d/%0d", group_nacks[0], group_nacks[1], group_nacks[2],
                     group_nacks[3]));

  check_registers();
  check_fail_log();
  check_models();
  report_measures();
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask

// ==========================================================================
// Entry
// ==========================================================================

task automatic group_err_case();
  /*verilator no_inline_task*/
  if (group_programs == 0) fail("group case without a program");
  case (group_err_kind)
    GroupErrReset: group_reset_case();
    GroupErrStaleAck: begin
      group_setup();
      group_stale_ack_case();
    end
    default: begin
      group_setup();
      group_run_all();
    end
  endcase
  group_err_finish();
endtask
