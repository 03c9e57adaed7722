// ============================================================================
// tb_top_poll_quiet.svh
// Status polls against the quiet time after tagged words
// ============================================================================

// ==========================================================================
// Settings
// ==========================================================================

localparam int unsigned QuietMaxPrograms = 256;

bit          quiet_enable;
int unsigned quiet_timeout_of[QuietMaxPrograms];
int unsigned quiet_timeout;

function automatic bit quiet_setting(input string key, input logic [63:0] field[NumFields]);
  case (key)
    "quiet_program": begin
      quiet_enable = 1'b1;
      quiet_timeout_of[field[0]] = field[1];
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ==========================================================================
// Tagged words and polls of each domain channel
// ==========================================================================

// A session is followed from the START word taken by the host, which gives
// its tag. Every status word with that tag from then on restarts the quiet
// time, and a READ of EP_STATUS may leave only once STATUS_TIMEOUT cycles
// have passed without one. A poll is judged in the first cycle it is offered.
// A word in the cycle before that met a poll already formed, so the last
// word before it is the one judged.
bit          quiet_armed      [NumDomains];
logic [ 7:0] quiet_tag        [NumDomains];
bit          quiet_seen       [NumDomains];
longint      quiet_word       [NumDomains];
bit          quiet_seen_before[NumDomains];
longint      quiet_word_before[NumDomains];
bit          quiet_in_packet  [NumDomains];
bit          quiet_start_beat [NumDomains];
bit          quiet_offered    [NumDomains];
bit          quiet_start_due  [NumDomains];
bit          quiet_is_start   [NumDomains] [$];

// Polls judged, tagged words ahead of their START completion, and polls
// that followed such a word before the completion
int unsigned quiet_polls      [NumDomains];
int unsigned quiet_early_words[NumDomains];
int unsigned quiet_early_polls[NumDomains];
bit          quiet_margin_known;
longint      quiet_margin_min;

task automatic quiet_judge(input int unsigned d);
  /*verilator no_inline_task*/
  bit     seen;
  longint word;
  longint gap;

  seen = quiet_seen[d];
  word = quiet_word[d];
  if (seen && word == cycle - 1) begin
    seen = quiet_seen_before[d];
    word = quiet_word_before[d];
  end
  if (!quiet_armed[d] || !seen) return;
  gap = cycle - word;
  quiet_polls[d]++;
  if (quiet_start_due[d]) quiet_early_polls[d]++;
  if (!quiet_margin_known || gap - longint'(quiet_timeout) < quiet_margin_min) begin
    quiet_margin_known = 1'b1;
    quiet_margin_min   = gap - longint'(quiet_timeout);
  end
  if (gap <= longint'(quiet_timeout))
    fail($sformatf("domain %0d: status poll %0d cycles after a word with tag %0d, %s", d, gap,
                   quiet_tag[d], $sformatf("STATUS_TIMEOUT %0d, cycle %0d", quiet_timeout,
                                           cycle)));
endtask

always @(posedge clk) begin
  chan_cmd_t    command;
  status_word_t word;
  logic  [31:0] data;

  for (int d = 0; d < NumDomains; d++) begin
    if (!quiet_enable || !u_device.u_dut.ctrl_rst_n) begin
      quiet_armed[d]     = 1'b0;
      quiet_seen[d]      = 1'b0;
      quiet_in_packet[d] = 1'b0;
      quiet_offered[d]   = 1'b0;
      quiet_start_due[d] = 1'b0;
      quiet_is_start[d].delete();
      continue;
    end

    // Requests offered and taken
    command = chan_cmd_t'(u_device.u_dut.u_host.chan_host_req_data[d]);
    data = u_device.u_dut.u_host.chan_host_req_data[d];
    if (u_device.u_dut.u_host.chan_host_req_valid[d] && !quiet_in_packet[d] &&
        command.op == OP_READ && command.addr == EpStatus && !quiet_offered[d]) begin
      quiet_offered[d] = 1'b1;
      quiet_judge(d);
    end
    if (u_device.u_dut.u_host.chan_host_req_valid[d] &&
        u_device.u_dut.u_host.host_chan_req_ready[d]) begin
      if (!quiet_in_packet[d]) begin
        quiet_offered[d]    = 1'b0;
        quiet_start_beat[d] = command.op == OP_WRITE && command.addr == EpCtrl;
        quiet_is_start[d].push_back(quiet_start_beat[d]);
      end else if (quiet_start_beat[d]) begin
        quiet_start_beat[d] = 1'b0;
        if (data[0]) begin
          quiet_armed[d]       = 1'b1;
          quiet_tag[d]         = data[15:8];
          quiet_seen[d]        = 1'b0;
          quiet_seen_before[d] = 1'b0;
          quiet_start_due[d]   = 1'b1;
        end
      end
      quiet_in_packet[d] = !u_device.u_dut.u_host.chan_host_req_last[d];
    end

    // Completions, in request order
    if (u_device.u_dut.u_host.host_chan_cpl_valid[d] && quiet_is_start[d].size() != 0) begin
      if (quiet_is_start[d].pop_front()) quiet_start_due[d] = 1'b0;
    end

    // Status words of the session. The netlist wrapper has no probe of the
    // host's status port, so the check runs on the RTL only.
`ifndef JLB_GATE_LEVEL
    word = status_word_t'(u_device.u_dut.u_host.host_sched_status[d]);
    if (u_device.u_dut.u_host.host_sched_status_valid[d] && quiet_armed[d] &&
        word.tag == quiet_tag[d]) begin
      quiet_seen_before[d] = quiet_seen[d];
      quiet_word_before[d] = quiet_word[d];
      quiet_seen[d]        = 1'b1;
      quiet_word[d]        = cycle;
      if (quiet_start_due[d]) quiet_early_words[d]++;
    end
`endif
  end
end

// ==========================================================================
// Flow
// ==========================================================================

task automatic quiet_finish();
  /*verilator no_inline_task*/
  int unsigned early;

  early = 0;
  for (int d = 0; d < NumDomains; d++) begin
    $display("MEASURE domain=%0d quiet_polls=%0d early_tagged_words=%0d polls_after_early_word=%0d",
             d, quiet_polls[d], quiet_early_words[d], quiet_early_polls[d]);
    early += quiet_early_polls[d];
    if (domain_sessions[d].size() != 0 && quiet_early_words[d] == 0)
      fail($sformatf("domain %0d: no tagged word before a START completion", d));
  end
  $display("MEASURE quiet_margin_min=%0d polls_after_early_word=%0d", quiet_margin_min, early);
endtask

// Programs one after the other, each with its own STATUS_TIMEOUT written
// while no program runs
task automatic quiet_case();
  /*verilator no_inline_task*/
  group_setup();
  for (int p = 0; p < group_programs; p++) begin
    u_device.u_apb.write(RegStatusTimeout, quiet_timeout_of[p]);
    quiet_timeout = quiet_timeout_of[p];
    group_run_program(p);
  end
  quiet_finish();
  group_err_finish();
endtask
