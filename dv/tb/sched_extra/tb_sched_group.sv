// ============================================================================
// tb_sched_group.sv
// Scheduler testbench for group sessions
// ============================================================================

`timescale 1ns / 1ps

module tb_sched_group;
  import jlb_pkg::*;
  import jlb_sched_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned CplLatency = 6;
  localparam int unsigned StatusLatency = 3;
  localparam int unsigned AbortCycles = 5;
  localparam int unsigned ReadGap = 0;
  localparam logic [NumDomains-1:0] ScanEnOneCycle = '1;
  localparam logic [31:0] ProgramBase = 32'h0002_0000;
  localparam logic [31:0] SeedBase = 32'h0004_0000;
  localparam logic [31:0] GoldenBase = 32'h0006_0000;
  localparam logic [31:0] MaskBase = 32'h0008_0000;
  localparam logic [31:0] ChainBase = 32'h000A_0000;
  localparam int unsigned GroupChannel = NumDomains;

  `include "tb_sched_harness.svh"

  // Fuse shadow valid, no key-on trigger or repair request
  assign fuse_shadow_valid = 1'b1;
  assign key_on = 1'b0;
  assign repair_req_p = '0;

  // ==========================================================================
  // Endpoint models
  // ==========================================================================

  // Each endpoint follows the session states of the specification: START
  // isolates, a group session waits for GO, every pattern takes a seed at its
  // start and every window end a golden, and ENDED reports the verdict
  typedef struct {
    chan_cmd_t   cmd;
    logic [31:0] payload[$];
  } request_t;

  sess_state_e         ep_state          [NumDomains];
  logic         [ 7:0] ep_tag            [NumDomains];
  bit                  ep_group          [NumDomains];
  bit                  ep_memory         [NumDomains];
  bit                  ep_member_flag    [NumDomains];
  verdict_e            ep_verdict        [NumDomains];
  int                  ep_seeds          [NumDomains];
  int                  ep_goldens        [NumDomains];
  int                  ep_seeds_used     [NumDomains];
  int                  ep_goldens_used   [NumDomains];
  int                  ep_pattern        [NumDomains];
  int                  ep_timer          [NumDomains];
  int                  ep_patterns       [NumDomains];
  int                  ep_window         [NumDomains];
  int                  ep_reseed         [NumDomains];
  logic         [63:0] ep_seed_lo        [NumDomains];
  logic         [31:0] ep_seed_words     [NumDomains] [ 3];
  logic         [31:0] ep_golden_lo      [NumDomains];
  logic         [95:0] ep_applied_seeds  [NumDomains] [ $];
  logic         [63:0] ep_applied_goldens[NumDomains] [ $];
  bit                  ep_seed_taken     [NumDomains];

  // Test settings per domain
  int                  iso_cycles        [NumDomains];
  int                  pattern_cycles    [NumDomains];
  bit                  iso_error         [NumDomains];
  int                  end_error_after   [NumDomains];
  int                  overflows         [NumDomains];
  int                  early_go          [NumDomains];
  int                  cfg_in_group      [NumDomains];
  bit                  link_broken       [NumDomains];
  bit                  hold_cpl          [NumDomains];
  int                  ep_fails          [NumDomains] [ $];
  int                  ep_fail_index     [NumDomains] [ $];
  int                  ep_next_index     [NumDomains];
  bit                  ep_failed         [NumDomains];
  bit                  fail_window       [NumDomains] [64];
  bit                  ep_chain          [NumDomains];
  bit                  ep_fail_chain     [NumDomains] [ $];
  bit                  head_found        [NumDomains] [ $];
  int unsigned         ended_status_at   [NumDomains];

  status_word_t        status_queue      [NumDomains] [ $];
  int unsigned         status_due        [NumDomains] [ $];
  status_word_t        last_status       [NumDomains];

  function automatic status_word_t ep_word(input int d);
    status_word_t word;
    word                  = '0;
    word.tag              = ep_tag[d];
    word.state            = ep_state[d];
    word.verdict          = (ep_state[d] == SESS_ENDED) ? ep_verdict[d] : VERDICT_NONE;
    word.seeds_used_low   = 4'(ep_seeds_used[d]);
    word.goldens_used_low = 4'(ep_goldens_used[d]);
    word.fail_count       = 4'(ep_fails[d].size());
    return word;
  endfunction

  // Chain vector of a failing window at an endpoint, a fixed scramble of the
  // domain and the window
  function automatic logic [NumChains-1:0] ep_chain_vector(input int d, input int window);
    logic [NumChains-1:0] vector;
    logic [31:0]          state;
    state = 32'h9E37_79B9 ^ (32'(d) << 24) ^ 32'(window);
    for (int w = 0; w < StaticMaskWords; w++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      vector[32*w+:32] = state;
    end
    return vector;
  endfunction

  // Fail FIFO head as EP_FAIL_HEAD0 to 3 show it
  function automatic chan_cpl_t fail_head(input int d, input chan_cpl_t cpl);
    if (ep_fails[d].size() != 0) begin
      cpl.rdata[0] = {1'b1, 2'b0, ep_fail_chain[d][0], 4'b0, 8'(ep_fail_index[d][0]),
                      16'(ep_fails[d][0])};
      cpl.rdata[1] = {12'b0, 4'(ep_fails[d].size()), 16'(ep_fails[d][0])};
      cpl.rdata[2] = 32'hA5A5_0000 | 32'(ep_fails[d][0]);
      cpl.rdata[3] = 32'(d);
    end
    return cpl;
  endfunction

  // Chain registers, four words from EP_CHAIN0 + part
  function automatic chan_cpl_t chain_words(input int d, input int part, input chan_cpl_t cpl);
    if (ep_fails[d].size() != 0 && ep_fail_chain[d][0]) begin
      logic [NumChains-1:0] vector;
      vector = ep_chain_vector(d, ep_fails[d][0]);
      for (int w = 0; w < MaxReadLen; w++) cpl.rdata[w] = vector[32*(part+w)+:32];
    end
    return cpl;
  endfunction

  task automatic send_status(input int d);
    /*verilator no_inline_task*/
    if (link_broken[d]) return;
    status_queue[d].push_back(ep_word(d));
    status_due[d].push_back(cycle + StatusLatency);
  endtask

  task automatic enter(input int d, input sess_state_e state);
    /*verilator no_inline_task*/
    ep_state[d] = state;
    ep_timer[d] = 0;
    // the buffers empty at the end of every session
    if (state == SESS_ENDED) begin
      ep_member_flag[d] = 1'b0;
      ep_seeds[d] = 0;
      ep_goldens[d] = 0;
    end
    send_status(d);
  endtask

  // One write word at a register address
  bit          ep_refused;
  int unsigned refused_starts[NumDomains];
  int unsigned dropped_starts[NumDomains];

  task automatic ep_write(input int d, input logic [10:0] addr, input logic [31:0] data,
                          input bit group);
    /*verilator no_inline_task*/
    if (group && !ep_member_flag[d] && (addr == EpSeedPush || addr == EpGoldenPush)) return;
    unique case (addr)
      EpCfg0: begin
        ep_member_flag[d] = group;
        if (ep_state[d] == SESS_IDLE || ep_state[d] == SESS_ENDED) begin
          ep_seeds[d]   = 0;
          ep_goldens[d] = 0;
        end
        ep_reseed[d] = int'(data[31:24]);
        ep_chain[d] = data[23];
      end
      EpCfg1: begin
        ep_member_flag[d] = group;
        ep_patterns[d] = int'(data[15:0]);
        ep_window[d] = int'(data[31:16]);
      end
      EpCfg2: ep_member_flag[d] = group;
      EpSeedLo: ep_seed_words[d][0] = data;
      EpSeedHi: ep_seed_words[d][1] = data;
      EpSeedPush: begin
        ep_seed_words[d][2] = data;
        if (ep_seeds[d] >= SeedBufDepth) begin
          overflows[d]++;
          fail($sformatf("seed buffer overflow at domain %0d", d));
        end else begin
          ep_seeds[d]++;
          ep_applied_seeds[d].push_back(
              {ep_seed_words[d][2], ep_seed_words[d][1], ep_seed_words[d][0]});
        end
      end
      EpGoldenLo: ep_golden_lo[d] = data;
      EpGoldenPush: begin
        if (ep_goldens[d] >= GoldenBufDepth) begin
          overflows[d]++;
          fail($sformatf("golden buffer overflow at domain %0d", d));
        end else begin
          ep_goldens[d]++;
          ep_applied_goldens[d].push_back({data, ep_golden_lo[d]});
        end
      end
      EpCtrl: begin
        ep_ctrl_t ctrl;
        ctrl = ep_ctrl_t'(data);
        // A START under the abort line never isolates. From the group
        // stream it is answered OK and dropped, otherwise refused.
        if (ctrl.start && sched_ep_abort[d] && group) begin
          dropped_starts[d]++;
        end else if (ctrl.start && sched_ep_abort[d]) begin
          ep_refused = 1'b1;
          refused_starts[d]++;
        end else if (ctrl.start && (ep_state[d] == SESS_IDLE || ep_state[d] == SESS_ENDED)) begin
          ep_tag[d] = ctrl.tag;
          ep_group[d] = group;
          ep_seeds_used[d] = 0;
          ep_goldens_used[d] = 0;
          ep_pattern[d] = 0;
          ep_seed_taken[d] = 1'b0;
          ep_failed[d] = 1'b0;
          ep_memory[d] = (ctrl.kind == KIND_MEMORY);
          enter(d, SESS_ISOLATE);
        end
      end
      EpFailRemove: begin
        if (ep_fails[d].size() != 0 && 8'(ep_fail_index[d][0]) == data[7:0]) begin
          void'(ep_fails[d].pop_front());
          void'(ep_fail_index[d].pop_front());
          void'(ep_fail_chain[d].pop_front());
        end
      end
      EpGo: begin
        if (ep_state[d] == SESS_WAIT_GO) enter(d, SESS_RUN);
        else if (ep_state[d] == SESS_ISOLATE) early_go[d]++;
      end
      default: begin
        if (addr >= EpMaskBase && addr < EpMaskBase + 16) ep_member_flag[d] = group;
        if (addr >= EpMemSetupBase && addr < EpMemSetupBase + 16) ep_member_flag[d] = group;
      end
    endcase
  endtask

  task automatic ep_apply(input int d, input request_t request, input bit group);
    /*verilator no_inline_task*/
    for (int w = 0; w < request.payload.size(); w++)
      ep_write(d, request.cmd.addr + 11'(w), request.payload[w], group);
  endtask

  // Pattern progress, one step per cycle
  task automatic ep_step(input int d);
    /*verilator no_inline_task*/
    if (!dom_pwr_on[d]) return;
    if (sched_ep_abort[d] && (ep_state[d] == SESS_IDLE || ep_state[d] == SESS_ENDED)) begin
      ep_seeds[d]   = 0;
      ep_goldens[d] = 0;
    end
    if (sched_ep_abort[d] && ep_state[d] != SESS_IDLE && ep_state[d] != SESS_ENDED) begin
      ep_timer[d]++;
      if (ep_timer[d] >= AbortCycles) begin
        ep_verdict[d] = VERDICT_ABORT;
        enter(d, SESS_ENDED);
      end
      return;
    end
    unique case (ep_state[d])
      SESS_ISOLATE: begin
        ep_timer[d]++;
        if (ep_timer[d] >= iso_cycles[d]) begin
          if (iso_error[d]) begin
            ep_verdict[d] = VERDICT_ERROR;
            enter(d, SESS_ENDED);
          end else begin
            enter(d, ep_group[d] ? SESS_WAIT_GO : SESS_RUN);
          end
        end
      end
      SESS_RUN: begin
        if (ep_memory[d]) begin
          ep_timer[d]++;
          if (ep_timer[d] >= pattern_cycles[d]) begin
            ep_verdict[d] = VERDICT_PASS;
            enter(d, SESS_ENDED);
          end
        end else if (!ep_seed_taken[d] && (ep_pattern[d] % ep_reseed[d] == 0)) begin
          if (ep_seeds[d] != 0) begin
            ep_seeds[d]--;
            ep_seeds_used[d]++;
            ep_seed_taken[d] = 1'b1;
            send_status(d);
          end
        end else begin
          ep_seed_taken[d] = 1'b1;
          ep_timer[d]++;
          if (ep_timer[d] >= pattern_cycles[d]) begin
            bit window_end;
            window_end = ((ep_pattern[d] + 1) % ep_window[d] == 0) ||
                         (ep_pattern[d] + 1 == ep_patterns[d]);
            if (!window_end || ep_goldens[d] != 0) begin
              if (window_end) begin
                ep_goldens[d]--;
                ep_goldens_used[d]++;
                send_status(d);
              end
              if (window_end && fail_window[d][ep_pattern[d]]) begin
                ep_fails[d].push_back(ep_pattern[d]);
                ep_fail_index[d].push_back(ep_next_index[d]);
                ep_fail_chain[d].push_back(ep_chain[d]);
                ep_next_index[d]++;
                ep_failed[d] = 1'b1;
                send_status(d);
              end
              ep_pattern[d]++;
              ep_timer[d] = 0;
              ep_seed_taken[d] = 1'b0;
              if (end_error_after[d] != 0 && ep_pattern[d] == end_error_after[d]) begin
                ep_verdict[d] = VERDICT_ERROR;
                enter(d, SESS_ENDED);
              end else if (ep_pattern[d] == ep_patterns[d]) begin
                ep_verdict[d] = ep_failed[d] ? VERDICT_FAIL : VERDICT_PASS;
                enter(d, SESS_ENDED);
              end
            end
          end
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Ring host
  // ==========================================================================

  request_t          requests          [NumDomains+1] [$];
  chan_cpl_t         cpl_queue         [NumDomains+1] [$];
  int unsigned       cpl_due           [NumDomains+1] [$];
  logic        [3:0] cpl_mask          [NumDomains+1] [$];
  request_t          open_request      [NumDomains+1];
  bit                open_valid        [NumDomains+1];
  int                group_fail_at;
  int unsigned       group_start_cpl_latency;
  resp_code_e        group_fail_code;
  int                group_link_errors;
  int                group_refused_beats;

  // Group channel backpressure in a fixed pattern of 16 cycles
  localparam logic [15:0] GroupReadyPattern = 16'b1011_0010_0111_0100;

  bit group_stall;

  assign host_group_req_ready = !group_stall || GroupReadyPattern[cycle[3:0]];

  // The models change their queues and states with blocking assignments at
  // the clock edge. The idle inputs follow copies taken after the edge, so
  // the scheduler samples the state from before the edge in every simulator.
  logic [NumDomains-1:0] chan_quiet_q;
  logic [NumDomains-1:0] group_entry_q;
  logic                  group_quiet_q;
  logic [NumDomains-1:0] ep_idle_q;

  always_comb begin
    chan_cmd_t offered_cmd;

    offered_cmd = chan_cmd_t'(group_host_req_data);
    for (int d = 0; d < NumDomains; d++) begin
      host_sched_idle[d] = chan_quiet_q[d] && !group_entry_q[d] && !chan_host_req_valid[d];

      // A group command offered and not yet taken counts for its members
      if (group_host_req_valid && !open_valid[GroupChannel] &&
          offered_cmd.dst[d])
        host_sched_idle[d] = 1'b0;
    end
    ep_sched_idle = ep_idle_q;
    host_sched_group_idle = group_quiet_q && !group_host_req_valid;
  end

  function automatic logic [3:0] link_mask();
    logic [3:0] mask;
    for (int d = 0; d < NumDomains; d++) mask[d] = link_broken[d];
    return mask;
  endfunction

  task automatic take_request(input int channel, input request_t request);
    /*verilator no_inline_task*/
    chan_cpl_t cpl;
    logic [3:0] mask;
    cpl = '0;
    cpl.op = request.cmd.op;
    cpl.code = RESP_OK;
    mask = '0;
    ep_refused = 1'b0;
    requests[channel].push_back(request);
    if (channel != GroupChannel && request.cmd.addr == EpFailHead)
      head_found[channel].push_back(ep_fails[channel].size() != 0);
    // len counts the payload words of a WRITE, and a READ carries none
    if ((request.cmd.op == OP_WRITE) ? (request.payload.size() != int'(request.cmd.len)) :
                                       (request.payload.size() != 0))
      fail($sformatf(
           "channel %0d request at 0x%03h: len %0d with %0d payload words",
           channel,
           request.cmd.addr,
           request.cmd.len,
           request.payload.size()
           ));
    if (channel == GroupChannel) begin
      mask = request.cmd.dst;
      if (mask == '0) fail("group request to an empty mask");
      if (request.cmd.op != OP_WRITE) fail("group request other than a WRITE");
      // the failing request ends with a link error, or is applied and refused
      if (group_fail_at >= 0 && requests[channel].size() == group_fail_at + 1) begin
        if (group_fail_code == RESP_OK) cpl.link_error = 1'b1;
        else cpl.code = group_fail_code;
      end
      for (int d = 0; d < NumDomains; d++)
      if (mask[d] && dom_pwr_on[d] && !link_broken[d] && !cpl.link_error)
        ep_apply(d, request, 1'b1);
      // A member behind a broken link never acknowledges, so the host runs
      // out of attempts on the request while the others apply it
      if ((mask & link_mask()) != '0) begin
        cpl.link_error = 1'b1;
        group_link_errors++;
      end
    end else if (link_broken[channel]) begin
      cpl.link_error = 1'b1;
    end else if (request.cmd.op == OP_WRITE) begin
      if (request.cmd.addr == EpCfg0 && group_status.active) cfg_in_group[channel]++;
      ep_apply(channel, request, 1'b0);
    end else if (request.cmd.addr == EpStatus) begin
      cpl.rdata[0] = ep_word(channel);
    end else if (request.cmd.addr == EpFailHead) begin
      cpl = fail_head(channel, cpl);
    end else if (request.cmd.addr[10:4] == EpChainBase[10:4]) begin
      cpl = chain_words(channel, int'(request.cmd.addr[3:0]), cpl);
    end
    if (ep_refused && cpl.code == RESP_OK && !cpl.link_error) cpl.code = RESP_REFUSED;
    cpl_queue[channel].push_back(cpl);
    if (channel == GroupChannel && request.cmd.addr == EpCtrl)
      cpl_due[channel].push_back(cycle + group_start_cpl_latency);
    else cpl_due[channel].push_back(cycle + CplLatency);
    cpl_mask[channel].push_back(mask);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      host_chan_cpl_valid <= '0;
      host_group_cpl_valid <= 1'b0;
      host_sched_status_valid <= '0;
    end else begin
      host_chan_cpl_valid <= '0;
      host_group_cpl_valid <= 1'b0;
      host_sched_status_valid <= '0;
      for (int c = 0; c <= NumDomains; c++) begin
        logic        valid;
        logic        last;
        logic [31:0] data;
        valid = (c == GroupChannel) ? group_host_req_valid && host_group_req_ready :
                                      chan_host_req_valid[c];
        if (c == GroupChannel && group_host_req_valid && !host_group_req_ready)
          group_refused_beats++;
        last  = (c == GroupChannel) ? group_host_req_last : chan_host_req_last[c];
        data  = (c == GroupChannel) ? group_host_req_data : chan_host_req_data[c];
        if (valid) begin
          if (!open_valid[c]) begin
            open_request[c].cmd = chan_cmd_t'(data);
            open_request[c].payload.delete();
            open_valid[c] = 1'b1;
          end else begin
            open_request[c].payload.push_back(data);
          end
          if (last) begin
            open_valid[c] = 1'b0;
            take_request(c, open_request[c]);
          end
        end
        // A power loss fails the group entries that name the domain
        if (c == GroupChannel) begin
          for (int n = 0; n < cpl_mask[c].size(); n++)
          if ((cpl_mask[c][n] & ~dom_pwr_on) != '0) cpl_queue[c][n].link_error = 1'b1;
        end else if (!dom_pwr_on[c]) begin
          for (int n = 0; n < cpl_queue[c].size(); n++) cpl_queue[c][n].link_error = 1'b1;
        end
        if (cpl_queue[c].size() != 0 && cpl_due[c][0] <= cycle &&
            !(c != GroupChannel && hold_cpl[c])) begin
          if (c == GroupChannel) begin
            host_group_cpl_valid <= 1'b1;
            host_group_cpl <= cpl_queue[c].pop_front();
          end else begin
            host_chan_cpl_valid[c] <= 1'b1;
            host_chan_cpl[c] <= cpl_queue[c].pop_front();
          end
          void'(cpl_due[c].pop_front());
          void'(cpl_mask[c].pop_front());
        end
      end
      for (int d = 0; d < NumDomains; d++) begin
        ep_step(d);
        if (status_queue[d].size() != 0 && status_due[d][0] <= cycle) begin
          last_status[d] = status_queue[d].pop_front();
          void'(status_due[d].pop_front());
          if (last_status[d].state == SESS_ENDED) ended_status_at[d] = cycle;
          host_sched_status_valid[d] <= 1'b1;
          host_sched_status[d] <= last_status[d];
        end
      end
    end

    // Copies for the idle inputs
    for (int d = 0; d < NumDomains; d++) begin
      logic entry;
      entry = 1'b0;
      for (int n = 0; n < cpl_mask[GroupChannel].size(); n++)
      if (cpl_mask[GroupChannel][n][d]) entry = 1'b1;
      chan_quiet_q[d]  <= (cpl_queue[d].size() == 0) && !open_valid[d];
      group_entry_q[d] <= entry;
      ep_idle_q[d]     <= (ep_state[d] == SESS_IDLE) || (ep_state[d] == SESS_ENDED);
    end
    group_quiet_q <= (cpl_queue[GroupChannel].size() == 0) && !open_valid[GroupChannel];
  end

  // A domain without power holds its cluster in reset
  always @(negedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (!dom_pwr_on[d]) begin
        ep_state[d] = SESS_IDLE;
        ep_seeds[d] = 0;
        ep_goldens[d] = 0;
        ep_member_flag[d] = 1'b0;
        status_queue[d].delete();
        status_due[d].delete();
      end
    end
  end

  // ==========================================================================
  // Reports
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) take_reports();
  end

  // ==========================================================================
  // Program contents
  // ==========================================================================

  int unsigned desc_patterns[16];
  int unsigned desc_reseed  [16];
  int unsigned desc_window  [16];

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // LOGIC descriptor n with its own tables
  task automatic put_logic_desc(input int n, input int d, input logic [3:0] members,
                                input logic [7:0] weight, input int patterns, input int reseed,
                                input int window, input bit last);
    /*verilator no_inline_task*/
    desc_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    word0 = '0;
    word0.domain = DomIdxW'(d);
    word0.kind = DESC_LOGIC;
    word0.last = last;
    word0.weight = weight;
    word0.pattern_count = 16'(patterns);
    word0.chain_len_m1 = 8'd31;
    word0.reseed_interval = 8'(reseed);
    word0.members = members;
    mem_words[base] = word0;
    for (int k = 1; k < 8; k++) mem_words[base+32'(8*k)] = '0;
    mem_words[base+32'd8]  = 64'(window);
    mem_words[base+32'd16] = {32'h0, SeedBase + 32'(n * 32'h1000)};
    mem_words[base+32'd24] = {32'h0, GoldenBase + 32'(n * 32'h1000)};
    mem_words[base+32'd32] = {32'h0, MaskBase + 32'(n * 32'h100)};
    for (int e = 0; e < ceil_div(patterns, reseed); e++) begin
      mem_words[SeedBase+32'(n*32'h1000+16*e)]   = {$urandom, $urandom};
      mem_words[SeedBase+32'(n*32'h1000+16*e+8)] = {$urandom, $urandom};
    end
    for (int e = 0; e < ceil_div(patterns, window); e++)
      mem_words[GoldenBase+32'(n*32'h1000+8*e)] = {$urandom, $urandom};
    for (int k = 0; k < 8; k++) mem_words[MaskBase+32'(n*32'h100+8*k)] = {$urandom, $urandom};
    desc_patterns[n] = patterns;
    desc_reseed[n]   = reseed;
    desc_window[n]   = window;
  endtask

  // MEMORY descriptor n with its setup block at the mask area
  task automatic put_memory_desc(input int n, input int d, input logic [3:0] members,
                                 input logic [7:0] weight, input bit last);
    /*verilator no_inline_task*/
    desc_mem_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    word0 = '0;
    word0.domain = DomIdxW'(d);
    word0.kind = DESC_MEMORY;
    word0.last = last;
    word0.weight = weight;
    word0.mem_enable = 8'h81;
    word0.bg_enable = 4'h5;
    word0.members = members;
    mem_words[base] = word0;
    for (int k = 1; k < 8; k++) mem_words[base+32'(8*k)] = '0;
    mem_words[base+32'd16] = {32'h0, MaskBase + 32'(n * 32'h100)};
    for (int k = 0; k < 8; k++) mem_words[MaskBase+32'(n*32'h100+8*k)] = {$urandom, $urandom};
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic int count_events(input int d, input verdict_e expected);
    int count;
    count = 0;
    foreach (events[n]) if (events[n].domain == d && events[n].verdict == expected) count++;
    return count;
  endfunction

  task automatic expect_count(input int d, input verdict_e expected, input int count,
                              input string what);
    /*verilator no_inline_task*/
    if (count_events(d, expected) != count)
      fail($sformatf(
           "%s: %0d reports of verdict %0d for domain %0d, expected %0d",
           what,
           count_events(
               d, expected
           ),
           expected,
           d,
           count
           ));
  endtask

  // Each member of a group reported once with its verdict
  task automatic expect_members(input logic [3:0] members, input verdict_e expected[NumDomains],
                                input string what);
    /*verilator no_inline_task*/
    for (int d = 0; d < NumDomains; d++) if (members[d]) expect_count(d, expected[d], 1, what);
  endtask

  // The seeds and goldens a domain applied are the table entries in order
  task automatic expect_tables(input int d, input int n, input int seeds, input int goldens,
                               input string what, input bit prefix = 1'b0);
    /*verilator no_inline_task*/
    if (prefix ? (ep_applied_seeds[d].size() < seeds || ep_applied_goldens[d].size() < goldens) :
                 (ep_applied_seeds[d].size() != seeds ||
                  ep_applied_goldens[d].size() != goldens)) begin
      fail($sformatf(
           "%s: domain %0d applied %0d seeds and %0d goldens, expected %0d and %0d",
           what,
           d,
           ep_applied_seeds[d].size(),
           ep_applied_goldens[d].size(),
           seeds,
           goldens
           ));
      return;
    end
    for (int e = 0; e < seeds; e++) begin
      logic [63:0] low;
      logic [63:0] high;
      low  = mem_words[SeedBase+32'(n*32'h1000+16*e)];
      high = mem_words[SeedBase+32'(n*32'h1000+16*e+8)];
      if (ep_applied_seeds[d][e] != {high[31:0], low}) fail($sformatf("%s: seed %0d", what, e));
    end
    for (int e = 0; e < goldens; e++) begin
      if (ep_applied_goldens[d][e] != mem_words[GoldenBase+32'(n*32'h1000+8*e)])
        fail($sformatf("%s: golden %0d", what, e));
    end
  endtask

  // Every table word of descriptor n was read exactly once
  task automatic expect_reads_once(input int n, input string what);
    /*verilator no_inline_task*/
    int seeds;
    int goldens;
    seeds   = ceil_div(desc_patterns[n], desc_reseed[n]);
    goldens = ceil_div(desc_patterns[n], desc_window[n]);
    for (int e = 0; e < 2 * seeds; e++) begin
      logic [31:0] addr;
      addr = SeedBase + 32'(n * 32'h1000 + 8 * e);
      if (!mem_reads.exists(addr) || mem_reads[addr] != 1)
        fail($sformatf("%s: seed word %0d", what, e));
    end
    if (mem_reads.exists(SeedBase + 32'(n * 32'h1000 + 16 * seeds)))
      fail($sformatf("%s: read past the seed table", what));
    for (int e = 0; e < goldens; e++) begin
      logic [31:0] addr;
      addr = GoldenBase + 32'(n * 32'h1000 + 8 * e);
      if (!mem_reads.exists(addr) || mem_reads[addr] != 1)
        fail($sformatf("%s: golden %0d", what, e));
    end
    for (int k = 0; k < 8; k++) begin
      logic [31:0] addr;
      addr = MaskBase + 32'(n * 32'h100 + 8 * k);
      if (!mem_reads.exists(addr) || mem_reads[addr] != 1)
        fail($sformatf("%s: mask word %0d", what, k));
    end
  endtask

  // The group requests start with configuration, mask, preload and START
  // with the tag, and GO follows START; dst is the mask of the members still
  // in the group
  task automatic expect_group_setup(input int n, input logic [3:0] members, input string what);
    /*verilator no_inline_task*/
    int first_go;
    request_t request;
    if (requests[GroupChannel].size() < 5) begin
      fail($sformatf("%s: %0d group requests", what, requests[GroupChannel].size()));
      return;
    end
    request = requests[GroupChannel][0];
    if (request.cmd.addr != EpCfg0 || request.payload.size() != 3 || request.cmd.dst != members)
      fail(
          $sformatf(
          "%s: configuration request addr 0x%03h dst 0x%0h", what, request.cmd.addr, request.cmd.dst
          ));
    request = requests[GroupChannel][1];
    if (request.cmd.addr != EpMaskBase || request.payload.size() != 16)
      fail($sformatf("%s: mask request", what));
    else begin
      for (int w = 0; w < 16; w++) begin
        logic [63:0] word;
        word = mem_words[MaskBase+32'(n*32'h100+8*(w/2))];
        if (request.payload[w] != word[32*(w%2)+:32]) fail($sformatf("%s: mask word %0d", what, w));
      end
    end
    first_go = -1;
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.addr == EpGo && first_go < 0) first_go = k;
    end
    if (first_go < 1) fail($sformatf("%s: no GO", what));
    else if (requests[GroupChannel][first_go-1].cmd.addr != EpCtrl)
      fail($sformatf("%s: GO does not follow START", what));
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if ((requests[GroupChannel][k].cmd.dst & ~members) != '0)
        fail($sformatf(
             "%s: request %0d to dst 0x%0h outside the group",
             what,
             k,
             requests[GroupChannel][k].cmd.dst
             ));
    end
  endtask

  // Nothing but status polls and fail reads on a member's own channel
  task automatic expect_quiet_member(input int d, input string what);
    /*verilator no_inline_task*/
    for (int k = 0; k < requests[d].size(); k++) begin
      if (requests[d][k].cmd.op == OP_WRITE && requests[d][k].cmd.addr != EpFailRemove)
        fail($sformatf(
             "%s: WRITE at 0x%03h on member %0d's channel", what, requests[d][k].cmd.addr, d));
    end
  endtask

  task automatic start_program();
    /*verilator no_inline_task*/
    wait_register_ready();
    sw_start_p = 1'b1;
    @(negedge clk);
    sw_start_p = 1'b0;
  endtask

  task automatic wait_program(input int count);
    /*verilator no_inline_task*/
    int unsigned limit;
    limit = cycle + 40000;
    while (results.size() < count && cycle < limit) @(posedge clk);
    if (results.size() < count) fail("program did not end");
  endtask

  task automatic sw_abort();
    /*verilator no_inline_task*/
    @(negedge clk);
    sw_abort_p = 1'b1;
    @(negedge clk);
    sw_abort_p = 1'b0;
  endtask

  task automatic reset_records();
    /*verilator no_inline_task*/
    events.delete();
    results.delete();
    mem_reads.delete();
    for (int c = 0; c <= NumDomains; c++) requests[c].delete();
    for (int d = 0; d < NumDomains; d++) begin
      ep_applied_seeds[d].delete();
      ep_applied_goldens[d].delete();
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  verdict_e all_pass [NumDomains] = '{VERDICT_PASS, VERDICT_PASS, VERDICT_PASS, VERDICT_PASS};
  verdict_e all_error[NumDomains] = '{VERDICT_ERROR, VERDICT_ERROR, VERDICT_ERROR, VERDICT_ERROR};
  verdict_e all_abort[NumDomains] = '{VERDICT_ABORT, VERDICT_ABORT, VERDICT_ABORT, VERDICT_ABORT};

  // A group of the given members streams its tables once and every member
  // applies every entry in order, then an ordinary descriptor runs
  task automatic test_stream(input logic [3:0] members);
    /*verilator no_inline_task*/
    // the last member isolates past the status timeout, so the others poll
    for (int d = 0; d < NumDomains; d++) iso_cycles[d] = 10 + 17 * d;
    iso_cycles[3] = 700;
    put_logic_desc(0, 0, members, 8'd20, 12, 1, 2, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 4, 1, 4, 1'b1);
    start_program();
    wait_program(1);
    expect_members(members & 4'b1110, all_pass, "group session");
    expect_count(0, VERDICT_PASS, members[0] ? 2 : 1, "domain 0 in the group and alone");
    if (events.size() != $countones(members) + 1) fail($sformatf("%0d events", events.size()));
    if (members[0]) expect_event(events.size() - 1, 0, VERDICT_PASS, "ordinary after the group");
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program result");
    expect_group_setup(0, members, "group stream");
    expect_reads_once(0, "group tables");
    expect_reads_once(1, "ordinary tables");
    for (int d = 1; d < NumDomains; d++) begin
      if (members[d]) begin
        expect_tables(d, 0, 12, 6, $sformatf("member %0d", d));
        expect_quiet_member(d, "group stream");
      end
    end
    // members waiting in WAIT_GO past STATUS_TIMEOUT read their status
    if (members[3]) begin
      for (int d = 0; d < 3; d++) begin
        int polls;
        polls = 0;
        for (int k = 0; k < requests[d].size(); k++)
        if (requests[d][k].cmd.op == OP_READ && requests[d][k].cmd.addr == EpStatus) polls++;
        if (members[d] && polls == 0) fail($sformatf("no status poll by member %0d", d));
      end
    end
    if (members[0]) expect_tables(0, 0, 12, 6, "member 0", 1'b1);
    else expect_tables(0, 1, 4, 1, "ordinary session");
    foreach (early_go[d]) if (early_go[d] != 0) fail($sformatf("GO before WAIT_GO at %0d", d));
    if (group_status.active || group_status.members != members)
      fail("GROUP_STATUS after the session");
  endtask

  // Credits follow the slowest member, so the fast one waits and neither
  // buffer overflows
  task automatic test_slowest();
    /*verilator no_inline_task*/
    pattern_cycles[2] = 90;
    iso_cycles[0] = 5;
    iso_cycles[2] = 60;
    put_logic_desc(0, 0, 4'b0101, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 1, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    expect_members(4'b0101, all_pass, "slowest member");
    expect_count(1, VERDICT_PASS, 1, "ordinary descriptor beside the group");
    expect_tables(0, 0, 10, 10, "fast member");
    expect_tables(2, 0, 10, 10, "slow member");
    expect_group_setup(0, 4'b0101, "slowest member");
    if (overflows[0] != 0 || overflows[2] != 0) fail("buffer overflow");
  endtask

  // A member whose isolation fails leaves before GO, GO goes to the others,
  // and they pass
  task automatic test_left_go();
    /*verilator no_inline_task*/
    iso_error[1]  = 1'b1;
    iso_cycles[1] = 8;
    iso_cycles[0] = 40;
    iso_cycles[3] = 70;
    put_logic_desc(0, 0, 4'b1011, 8'd20, 8, 1, 2, 1'b0);
    put_logic_desc(1, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[1] = VERDICT_ERROR;
      expect_members(4'b1011, expected, "GO with a member that left");
    end
    expect_count(2, VERDICT_PASS, 1, "ordinary descriptor beside the group");
    if (events.size() != 4) fail($sformatf("%0d events", events.size()));
    expect_tables(0, 0, 8, 4, "member 0");
    expect_tables(3, 0, 8, 4, "member 3");
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.addr == EpGo &&
          requests[GroupChannel][k].cmd.dst != 4'b1001)
        fail($sformatf("GO to 0x%0h", requests[GroupChannel][k].cmd.dst));
    end
    expect_group_setup(0, 4'b1011, "GO with a member that left");
  endtask

  // A member that ends mid-session leaves the group and later refills skip
  // it, down to a mask of the one remaining member
  task automatic test_leave(input logic [3:0] members, input int leaver);
    /*verilator no_inline_task*/
    verdict_e expected[NumDomains];
    end_error_after[leaver] = 3;
    put_logic_desc(0, 0, members, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    expected = all_pass;
    expected[leaver] = VERDICT_ERROR;
    expect_members(members & 4'b1110, expected, "member leaving");
    expect_count(0, VERDICT_PASS, 2, "member 0 and the ordinary descriptor");
    expect_event($countones(members), 0, VERDICT_PASS, "ordinary descriptor after the group");
    for (int d = 1; d < NumDomains; d++) begin
      if (members[d] && d != leaver) expect_tables(d, 0, 10, 10, $sformatf("member %0d", d));
    end
    expect_tables(0, 0, 10, 10, "member 0", 1'b1);
    if (overflows[leaver] != 0) fail("overflow at the member that left");
    begin
      logic [3:0] last_dst;
      last_dst = requests[GroupChannel][requests[GroupChannel].size()-1].cmd.dst;
      if (last_dst != (members & ~(4'b0001 << leaver)))
        fail($sformatf("last refill to 0x%0h", last_dst));
    end
  endtask

  // A member of a group of two loses its link and leaves through its own
  // abort path. The remaining member gets its refills alone and passes, and
  // the abort line of the member that left is released.
  task automatic test_leave_broken();
    /*verilator no_inline_task*/
    logic [3:0] members;
    int         leaver;
    int         taken;
    int         after_leave;
    int         quiet;
    members = 4'b0110;
    leaver = 2;
    cfg.status_timeout = 16'd30;
    pattern_cycles[1] = 150;
    pattern_cycles[2] = 150;
    put_logic_desc(0, 0, members, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    // break the link in a quiet gap after a refill, so the poll fails
    // before the next refill
    while (ep_seeds_used[leaver] < 3) @(posedge clk);
    taken = requests[GroupChannel].size();
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet++;
      if (requests[GroupChannel].size() != taken) quiet = 0;
      taken = requests[GroupChannel].size();
    end
    @(negedge clk);
    link_broken[leaver] = 1'b1;
    taken = requests[GroupChannel].size();
    while (group_status.in_group[leaver] && results.size() == 0) @(posedge clk);
    after_leave = requests[GroupChannel].size();
    if (after_leave != taken) fail("group request sent after the link broke");
    wait_program(1);
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[leaver] = VERDICT_ERROR;
      expect_members(members, expected, "member behind a broken link");
    end
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    expect_tables(1, 0, 10, 10, "remaining member");
    if (group_link_errors != 0) fail($sformatf("%0d group link errors", group_link_errors));
    if (requests[GroupChannel].size() == after_leave) fail("no refill after the member left");
    for (int k = after_leave; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.dst != 4'b0010)
        fail($sformatf("refill %0d to 0x%0h", k, requests[GroupChannel][k].cmd.dst));
    end
    if (sched_ep_abort[leaver]) fail("abort line of the member that left still high");
  endtask

  // Group skips: weight times members over the budget, a member powered
  // down and a single member, each reported once per member in order, each
  // followed by an ordinary descriptor that runs
  task automatic test_skips();
    /*verilator no_inline_task*/
    dom_pwr_on[3] = 1'b0;
    put_logic_desc(0, 0, 4'b0111, 8'd40, 4, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd40, 3, 1, 1, 1'b0);
    put_logic_desc(2, 0, 4'b1010, 8'd20, 4, 1, 1, 1'b0);
    put_logic_desc(3, 1, 4'b0000, 8'd20, 3, 1, 1, 1'b0);
    put_logic_desc(4, 0, 4'b0100, 8'd20, 4, 1, 1, 1'b0);
    put_logic_desc(5, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b0);
    put_logic_desc(6, 0, 4'b0011, 8'd50, 4, 1, 1, 1'b0);
    put_logic_desc(7, 1, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    // skip reports come in program order, once per member, lowest first
    begin
      report_t skips[$];
      int expected_domain[6] = '{0, 1, 2, 1, 3, 2};
      verdict_e expected_verdict[6] = '{
          VERDICT_ERROR,
          VERDICT_ERROR,
          VERDICT_ERROR,
          VERDICT_NOT_RUN,
          VERDICT_NOT_RUN,
          VERDICT_ERROR
      };
      foreach (events[n]) if (events[n].verdict != VERDICT_PASS) skips.push_back(events[n]);
      if (skips.size() != 6) fail($sformatf("%0d skip reports", skips.size()));
      else begin
        foreach (skips[n]) begin
          if (skips[n].domain != expected_domain[n] || skips[n].verdict != expected_verdict[n])
            fail($sformatf(
                 "skip report %0d domain %0d verdict %0d", n, skips[n].domain, skips[n].verdict));
        end
      end
    end
    expect_count(0, VERDICT_PASS, 2, "ordinary after the heavy group and the budget group");
    expect_count(1, VERDICT_PASS, 3, "ordinaries and the budget group");
    expect_count(2, VERDICT_PASS, 1, "ordinary after the single member");
    if (events.size() != 12) fail($sformatf("%0d events", events.size()));
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // A group error ends every member with ERROR, then an ordinary descriptor
  // runs
  task automatic test_group_error(input string kind);
    /*verilator no_inline_task*/
    logic [3:0] members;
    members = 4'b1110;
    pattern_cycles[1] = 60;
    put_logic_desc(0, 1, members, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 1, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    case (kind)
      "link":  group_fail_at = 7;
      "code": begin
        group_fail_at   = 6;
        group_fail_code = RESP_BUSY;
      end
      "axi":   mem_error[SeedBase+32'(16*5)] = 1'b1;
      default: ;
    endcase
    start_program();
    if (kind == "power") begin
      while (ep_seeds_used[2] < 3) @(posedge clk);
      @(negedge clk);
      dom_pwr_on[3] = 1'b0;
      repeat (10) @(negedge clk);
      dom_pwr_on[3] = 1'b1;
    end
    wait_program(1);
    expect_members(members, all_error, {kind, " group error"});
    expect_event(3, 1, VERDICT_PASS, "ordinary descriptor after the group error");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    for (int d = 1; d < NumDomains; d++) begin
      if (ep_state[d] != SESS_ENDED && ep_state[d] != SESS_IDLE)
        fail($sformatf("member %0d left in state %0d", d, ep_state[d]));
    end
  endtask

  // An abort during the run ends every member with ABORT, and the next
  // program with an ordinary descriptor passes
  task automatic test_abort(input int when);
    /*verilator no_inline_task*/
    put_logic_desc(0, 0, 4'b1111, 8'd20, 12, 1, 1, 1'b1);
    pattern_cycles[3] = 50;
    start_program();
    if (when == 0) while (requests[GroupChannel].size() < 2) @(posedge clk);
    else while (ep_seeds_used[0] < 3) @(posedge clk);
    sw_abort();
    wait_program(1);
    expect_members(4'b1111, all_abort, "group abort");
    if (results.size() != 1 || results[0] != PROG_ABORTED) fail("program result");
    wait_cycles(100);
    if (group_status.active) fail("group context active after the abort");
    begin
      int sent_before;
      sent_before = requests[GroupChannel].size();
      put_logic_desc(1, 3, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
      cfg.program_base[TRIG_SW] = ProgramBase + 32'd64;
      start_program();
      wait_program(2);
      expect_event(4, 3, VERDICT_PASS, "ordinary descriptor after the abort");
      if (requests[GroupChannel].size() != sent_before) fail("group request after the abort");
    end
  endtask

  // A MEMORY group: configuration, setup block, START with the masks, GO
  task automatic test_memory();
    /*verilator no_inline_task*/
    ep_ctrl_t ctrl;
    put_memory_desc(0, 0, 4'b0011, 8'd20, 1'b0);
    put_logic_desc(1, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    expect_members(4'b0011, all_pass, "memory group");
    expect_count(2, VERDICT_PASS, 1, "ordinary descriptor beside the memory group");
    if (requests[GroupChannel].size() != 4) begin
      fail($sformatf("%0d group requests", requests[GroupChannel].size()));
    end else begin
      if (requests[GroupChannel][0].cmd.addr != EpCfg2 ||
          requests[GroupChannel][0].payload.size() != 1)
        fail("memory configuration");
      if (requests[GroupChannel][1].cmd.addr != EpMemSetupBase ||
          requests[GroupChannel][1].payload.size() != 16)
        fail("setup block");
      ctrl = ep_ctrl_t'(requests[GroupChannel][2].payload[0]);
      if (requests[GroupChannel][2].cmd.addr != EpCtrl || ctrl.kind != KIND_MEMORY ||
          ctrl.mem_enable != 8'h81 || ctrl.bg_enable != 4'h5 || !ctrl.start)
        fail("memory START");
      if (requests[GroupChannel][3].cmd.addr != EpGo ||
          requests[GroupChannel][3].payload[0] != 32'h1)
        fail("memory GO");
    end
    expect_quiet_member(0, "memory group");
    expect_quiet_member(1, "memory group");
  endtask

  // A group whose weight times members does not fit beside a running session
  // waits at the head until that session has released its weight
  task automatic test_budget_wait();
    /*verilator no_inline_task*/
    pattern_cycles[0] = 60;
    put_logic_desc(0, 0, 4'b0000, 8'd50, 8, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0110, 8'd30, 4, 1, 1, 1'b0);
    put_logic_desc(2, 3, 4'b0000, 8'd10, 3, 1, 1, 1'b1);
    start_program();
    while (requests[GroupChannel].size() == 0 && results.size() == 0) @(posedge clk);
    if (ep_state[0] != SESS_ENDED) fail("group started while the first session held its weight");
    if (requests[3].size() != 0) fail("later descriptor admitted ahead of the waiting group");
    wait_program(1);
    expect_count(0, VERDICT_PASS, 1, "first session");
    expect_members(4'b0110, all_pass, "group after the wait");
    expect_count(3, VERDICT_PASS, 1, "ordinary descriptor after the group");
    expect_tables(1, 1, 4, 4, "member 1");
    expect_tables(2, 1, 4, 4, "member 2");
  endtask

  // The lowest member, whose queues serve the group, leaves early. The others
  // still get every entry, and its domain runs again only after the group.
  task automatic test_leave_lead();
    /*verilator no_inline_task*/
    end_error_after[1] = 2;
    put_logic_desc(0, 0, 4'b1110, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 1, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    while (ep_state[1] != SESS_ENDED) @(posedge clk);
    end_error_after[1] = 0;
    wait_program(1);
    if (cfg_in_group[1] != 0) fail("domain of the lowest member admitted while the group ran");
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[1] = VERDICT_ERROR;
      expect_members(4'b1100, expected, "lowest member leaving");
    end
    expect_count(1, VERDICT_ERROR, 1, "lowest member");
    expect_count(1, VERDICT_PASS, 1, "ordinary descriptor on the lowest member's domain");
    expect_event(events.size() - 1, 1, VERDICT_PASS, "ordinary descriptor after the group");
    expect_tables(2, 0, 10, 10, "member 2");
    expect_tables(3, 0, 10, 10, "member 3");
    expect_reads_once(0, "group tables");
  endtask

  // A member with failing windows drains its fail FIFO on its own channel
  // into the fail log, in window order, and reports FAIL; the other passes
  task automatic test_fail_drain();
    /*verilator no_inline_task*/
    fail_window[2][1] = 1'b1;
    fail_window[2][3] = 1'b1;
    fail_window[2][4] = 1'b1;
    put_logic_desc(0, 0, 4'b0101, 8'd20, 6, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[2] = VERDICT_FAIL;
      expect_members(4'b0100, expected, "member with failing windows");
    end
    expect_count(0, VERDICT_PASS, 2, "member 0 and the ordinary descriptor");
    if (fail_log.size() != 3) begin
      fail($sformatf("%0d fail log entries", fail_log.size()));
    end else begin
      int windows[3] = '{1, 3, 4};
      foreach (fail_log[n]) begin
        if (fail_log[n].domain != 2 || fail_log[n].entry.window_index != 16'(windows[n]) ||
            fail_log[n].entry.last_pattern != 16'(windows[n]) ||
            fail_log[n].entry.signature != {32'd2, 32'hA5A5_0000 | 32'(windows[n])})
          fail($sformatf(
               "fail log entry %0d: domain %0d window %0d",
               n,
               fail_log[n].domain,
               fail_log[n].entry.window_index
               ));
      end
    end
    if (ep_fails[2].size() != 0) fail("entries left in the member's fail FIFO");
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.addr == EpFailRemove) fail("fail removal as a group write");
    end
  endtask

  // Group of four with chain capture. The lowest member drains its own
  // entries while its queues still serve the group's seeds and goldens. An
  // error response on the chain table entry of a window, on the lowest
  // member's own read, before ENDED for another member and after ENDED for a
  // third, logs that entry without its vector and ends no member, so each
  // keeps the endpoint's verdict.
  task automatic test_chain_member();
    /*verilator no_inline_task*/
    localparam logic [31:0] TableAddr = ChainBase + 32'h0040;
    desc_word0_t word0;
    int          windows[NumDomains][$];
    bit          flags[NumDomains][$];
    put_logic_desc(0, 0, 4'b1111, 8'd20, 40, 1, 1, 1'b0);
    put_logic_desc(1, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    word0 = desc_word0_t'(mem_words[ProgramBase]);
    word0.chain_capture = 1'b1;
    mem_words[ProgramBase] = word0;
    mem_words[ProgramBase+32'd40] = {32'h0, TableAddr};
    for (int w = 0; w < 40; w++) begin
      for (int k = 0; k < 8; k++) mem_words[TableAddr+32'(64*w+8*k)] = {$urandom, $urandom};
    end
    mem_error[TableAddr+32'(64*2+16)] = 1'b1;
    mem_error[TableAddr+32'(64*3)] = 1'b1;
    mem_error[TableAddr+32'(64*39+56)] = 1'b1;
    fail_window[0][1] = 1'b1;
    fail_window[0][3] = 1'b1;
    fail_window[1][2] = 1'b1;
    fail_window[3][5] = 1'b1;
    fail_window[3][39] = 1'b1;
    windows[0] = '{1, 3};
    flags[0] = '{1'b1, 1'b0};
    windows[1] = '{2};
    flags[1] = '{1'b0};
    windows[3] = '{5, 39};
    flags[3] = '{1'b1, 1'b0};
    start_program();
    wait_program(1);
    wait_cycles(20);

    expect_count(0, VERDICT_FAIL, 1, "lowest member with a vector");
    expect_count(1, VERDICT_FAIL, 1, "member with a table error before ENDED");
    expect_count(2, VERDICT_PASS, 2, "member without fails and the ordinary descriptor");
    expect_count(3, VERDICT_FAIL, 1, "member with a table error after ENDED");
    if (events.size() != 5) fail($sformatf("%0d events", events.size()));
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    if (axi_errors != 3) fail($sformatf("%0d read errors counted, expected 3", axi_errors));
    if (ep_chain_cfg_seen() != 1'b1) fail("chain capture bit not in the group configuration");
    for (int d = 0; d < NumDomains; d++) begin
      expect_tables(d, 0, 40, 40, $sformatf("member %0d", d), d == 2);
      expect_member_drain(d, TableAddr, windows[d], flags[d]);
      if (ep_fails[d].size() != 0) fail($sformatf("entries left at member %0d", d));
    end
    expect_reads_once(0, "group tables");

    // the lowest member's table read lies among the group's seed reads, and
    // the last one of member 3 follows its ENDED
    begin
      int table_read;
      int seeds_after;
      table_read = -1;
      seeds_after = 0;
      foreach (reads_seen[n]) begin
        if (reads_seen[n].addr == TableAddr + 32'd64) table_read = n;
        else if (table_read >= 0 && reads_seen[n].addr >= SeedBase &&
                 reads_seen[n].addr < SeedBase + 32'h1000)
          seeds_after++;
      end
      if (table_read < 0 || seeds_after == 0)
        fail("no seed read of the group after the lowest member's table read");
      foreach (reads_seen[n]) begin
        if (reads_seen[n].addr == TableAddr + 32'(64 * 39) &&
            reads_seen[n].ready_at <= ended_status_at[3])
          fail("table read of member 3's last window before its ENDED");
      end
    end
  endtask

  function automatic bit ep_chain_cfg_seen();
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.addr == EpCfg0) return requests[GroupChannel][k].payload[0][23];
    end
    return 1'b0;
  endfunction

  // The drain of member d on its own channel: per entry the head READ, four
  // chain READs for a chain entry and the remove WRITE, and the fail log
  // entry with its flag and the table entry XOR the chain registers
  task automatic expect_member_drain(input int d, input logic [31:0] table_addr,
                                     input int windows[$], input bit flags[$]);
    /*verilator no_inline_task*/
    int logged[$];
    int r;
    int head;
    foreach (fail_log[n]) if (int'(fail_log[n].domain) == d) logged.push_back(n);
    if (logged.size() != windows.size()) begin
      fail($sformatf("member %0d: %0d fail log entries, expected %0d", d, logged.size(),
                     windows.size()));
      return;
    end
    r = 0;
    head = 0;
    foreach (windows[e]) begin
      logic [NumChains-1:0] expected;
      fail_log_entry_t      entry;
      entry = fail_log[logged[e]];
      for (int k = 0; k < 8; k++) expected[64*k+:64] = mem_words[table_addr+32'(64*windows[e]+8*k)];
      expected = expected ^ ep_chain_vector(d, windows[e]);
      if (entry.entry.window_index != 16'(windows[e]) || entry.chain != flags[e])
        fail($sformatf("member %0d entry %0d: window %0d flag %0d, expected window %0d flag %0d", d,
                       e, entry.entry.window_index, entry.chain, windows[e], flags[e]));
      else if (flags[e] && fail_chains[logged[e]] != expected)
        fail($sformatf("member %0d entry %0d: vector", d, e));

      // head READ that found the entry, then its chain READs and its removal
      while (r < requests[d].size()) begin
        if (requests[d][r].cmd.addr == EpFailHead) begin
          head++;
          if (head_found[d][head-1]) break;
        end
        r++;
      end
      r++;
      for (int k = 0; k < 4; k++) begin
        while (r < requests[d].size() && requests[d][r].cmd.addr == EpStatus) r++;
        if (r >= requests[d].size() || requests[d][r].cmd.op != OP_READ ||
            requests[d][r].cmd.addr != EpChainBase + 11'(4 * k))
          fail($sformatf("member %0d entry %0d: chain READ %0d", d, e, k));
        r++;
      end
      while (r < requests[d].size() && requests[d][r].cmd.addr == EpStatus) r++;
      if (r >= requests[d].size() || requests[d][r].cmd.addr != EpFailRemove)
        fail($sformatf("member %0d entry %0d: no removal after the chain READs", d, e));
      r++;
    end
  endtask

  // A MEMORY group with a member whose automatic repair failed at boot is
  // skipped with ERROR for both members, and an ordinary descriptor runs
  task automatic test_memory_unrepaired();
    /*verilator no_inline_task*/
    put_memory_desc(0, 0, 4'b1100, 8'd20, 1'b0);
    put_logic_desc(1, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    expect_count(3, VERDICT_ERROR, 2, "boot repair and the skipped group");
    expect_count(2, VERDICT_ERROR, 1, "skipped group");
    expect_count(2, VERDICT_PASS, 1, "ordinary descriptor after the skip");
    if (events.size() != 4) fail($sformatf("%0d events", events.size()));
    if (requests[GroupChannel].size() != 0) fail("group request for a skipped group");
  endtask


  // A member leaves through its own abort path (a link error on its own
  // channel) in the cycle before the group START is formed, or in the cycle
  // the START would be formed. The START is formed after the member left, so
  // it must not name it.
  int unsigned leave_cycle;
  bit          leave_armed;
  bit          leave_with_start;
  int          leave_domain;

  // The oldest held completion of a domain is given now, with link_error.
  // The task stays inlined, because the coverage build refuses blocking writes
  // to the completion ports from a function of its own.
  task automatic give_link_error(input int d);
    chan_cpl_t cpl;
    cpl = cpl_queue[d].pop_front();
    void'(cpl_due[d].pop_front());
    void'(cpl_mask[d].pop_front());
    cpl.link_error = 1'b1;
    host_chan_cpl_valid[d] = 1'b1;
    host_chan_cpl[d] = cpl;
  endtask

  // The START leaves the group context in the first cycle of state START
  // (code 4) in which no session context is in its configuration or mask
  // step (codes 1 and 2), so the error is given one cycle before that.
  logic start_hold_next;

  assign start_hold_next = (int'(u_dut.g_ctx[0].u_ctx.state_d) inside {1, 2}) ||
                           (int'(u_dut.g_ctx[1].u_ctx.state_d) inside {1, 2}) ||
                           (int'(u_dut.g_ctx[2].u_ctx.state_d) inside {1, 2}) ||
                           (int'(u_dut.g_ctx[3].u_ctx.state_d) inside {1, 2});

  logic leave_now;

  assign leave_now = leave_with_start ?
                     (int'(u_dut.u_group.state_q) == 4 && u_dut.u_group.pkt_start) :
                     (int'(u_dut.u_group.state_d) == 4 && !start_hold_next);

  always @(negedge clk) begin
    if (leave_armed && leave_now && cpl_queue[leave_domain].size() != 0) begin
      give_link_error(leave_domain);
      leave_armed = 1'b0;
      leave_cycle = cycle;
    end
  end

  task automatic test_leave_at_start(input bit same_cycle);
    /*verilator no_inline_task*/
    logic [3:0] members;
    int         start_index;
    members = 4'b0110;
    leave_domain = 2;
    leave_with_start = same_cycle;
    cfg.status_timeout = 16'd20;
    hold_cpl[leave_domain] = 1'b1;
    leave_armed = 1'b1;
    put_logic_desc(0, 0, members, 8'd20, 6, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    if (leave_armed) begin
      fail("the own-channel error was not injected at the group START");
      return;
    end
    start_index = -1;
    for (int k = 0; k < requests[GroupChannel].size(); k++)
    if (requests[GroupChannel][k].cmd.addr == EpCtrl && start_index < 0) start_index = k;
    if (start_index < 0) fail("no group START");
    else if (requests[GroupChannel][start_index].cmd.dst[leave_domain])
      fail($sformatf(
           "group START formed after member %0d left (cycle %0d) names it: dst 0x%0h",
           leave_domain,
           leave_cycle,
           requests[GroupChannel][start_index].cmd.dst
           ));
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[leave_domain] = VERDICT_ERROR;
      expect_members(members, expected, "member leaving before START");
    end
    // the domain of the member that left returns to function
    wait_cycles(200);
    if (ep_state[leave_domain] != SESS_ENDED && ep_state[leave_domain] != SESS_IDLE)
      fail($sformatf("member %0d left in state %0d", leave_domain, ep_state[leave_domain]));
  endtask

  // A member's tagged ENDED arrives in the cycle a refill would be formed
  // (group state RUN, code 6). That refill and every later request leave the
  // member out, and the remaining member gets every entry and passes.
  bit          ended_armed;
  int unsigned ended_cycle;
  int          ended_next;

  always @(negedge clk) begin
    if (ended_armed && int'(u_dut.u_group.state_q) == 6 && u_dut.u_group.pkt_start) begin
      // a beat shown now is the last one of an earlier request
      ended_next = requests[GroupChannel].size() + int'(group_host_req_valid);
      ep_verdict[leave_domain] = VERDICT_ERROR;
      enter(leave_domain, SESS_ENDED);
      host_sched_status_valid[leave_domain] = 1'b1;
      host_sched_status[leave_domain] = ep_word(leave_domain);
      ended_armed = 1'b0;
      ended_cycle = cycle;
    end
  end

  task automatic test_ended_refill();
    /*verilator no_inline_task*/
    logic [3:0] members;
    members = 4'b0110;
    leave_domain = 2;
    put_logic_desc(0, 0, members, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    while (ep_seeds_used[leave_domain] < 3 && results.size() == 0) @(posedge clk);
    ended_armed = 1'b1;
    wait_program(1);
    if (ended_armed) begin
      fail("ENDED was not given in the cycle of a refill");
      return;
    end
    if (requests[GroupChannel].size() <= ended_next) fail("no refill after the member left");
    for (int k = ended_next; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.dst != 4'b0010)
        fail($sformatf(
             "request %0d formed from the ENDED of member %0d (cycle %0d) on: dst 0x%0h",
             k,
             leave_domain,
             ended_cycle,
             requests[GroupChannel][k].cmd.dst
             ));
    end
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[leave_domain] = VERDICT_ERROR;
      expect_members(members, expected, "member ending at a refill");
    end
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    expect_tables(1, 0, 10, 10, "remaining member");
    if (overflows[1] != 0) fail("overflow at the remaining member");
  endtask

  // ==========================================================================
  // Leaves at a chosen step
  // ==========================================================================

  // One member leaves, by a link error on its held poll completion or by a
  // tagged ENDED, in the cycle a group request would be formed in a given
  // group state, or in the first cycle of a program abort. With step_reset,
  // rst_n also asserts in that cycle.
  typedef enum int {
    STEP_NONE,
    STEP_ERROR,
    STEP_ENDED
  } step_kind_e;

  step_kind_e  step_kind;
  int          step_state;
  bit          step_at_abort;
  bit          step_on_entry;
  bit          step_reset;
  verdict_e    step_verdict;
  bit          step_given;
  int unsigned step_cycle;
  int          step_next;

  logic step_now;

  assign step_now = step_at_abort ? u_dut.prog_ctx_abort :
                    (int'(u_dut.u_group.state_q) == step_state) &&
                    (step_on_entry || u_dut.u_group.pkt_start);

  // The endpoints, the ring host and the memory take rst_n with the scheduler
  task automatic reset_models();
    /*verilator no_inline_task*/
    for (int d = 0; d < NumDomains; d++) begin
      ep_state[d] = SESS_IDLE;
      ep_tag[d] = '0;
      ep_member_flag[d] = 1'b0;
      ep_seeds[d] = 0;
      ep_goldens[d] = 0;
      ep_seeds_used[d] = 0;
      ep_goldens_used[d] = 0;
      ep_fails[d].delete();
      ep_fail_index[d].delete();
      ep_fail_chain[d].delete();
      status_queue[d].delete();
      status_due[d].delete();
      last_status[d] = '0;
    end
    for (int c = 0; c <= NumDomains; c++) begin
      cpl_queue[c].delete();
      cpl_due[c].delete();
      cpl_mask[c].delete();
      open_valid[c] = 1'b0;
    end
    bursts.delete();
  endtask

  always @(negedge clk) begin
    if (step_kind != STEP_NONE && !step_given && rst_n && step_now &&
        (step_kind == STEP_ENDED || cpl_queue[leave_domain].size() != 0)) begin
      // requests formed before this cycle, one of them perhaps still being sent
      step_next = requests[GroupChannel].size() +
                  int'(open_valid[GroupChannel] || group_host_req_valid);
      if (step_kind == STEP_ERROR) begin
        give_link_error(leave_domain);
      end else begin
        ep_verdict[leave_domain] = step_verdict;
        enter(leave_domain, SESS_ENDED);
        host_sched_status_valid[leave_domain] = 1'b1;
        host_sched_status[leave_domain] = ep_word(leave_domain);
      end
      if (step_reset) begin
        rst_n = 1'b0;
        reset_models();
      end
      step_given = 1'b1;
      step_cycle = cycle;
    end
  end

  // Every group request from the leave on goes to the remaining members
  task automatic expect_after_step(input logic [3:0] remaining, input string what);
    /*verilator no_inline_task*/
    if (!step_given) begin
      fail($sformatf("%s: the leave was not given", what));
      return;
    end
    if (requests[GroupChannel].size() <= step_next)
      fail($sformatf("%s: no group request after the leave", what));
    for (int k = step_next; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.dst != remaining)
        fail($sformatf(
             "%s: request %0d at 0x%03h formed from the leave (cycle %0d) on: dst 0x%0h",
             what,
             k,
             requests[GroupChannel][k].cmd.addr,
             step_cycle,
             requests[GroupChannel][k].cmd.dst
             ));
    end
  endtask

  // In a group of two, one member leaves in the cycle a request of the given
  // group state would be formed (2 mask, 3 preload, 5 GO). The remaining
  // member gets that request and every later one alone, applies every entry
  // and passes. The member that left reports ERROR for its own link error or
  // the verdict of its ENDED, and its domain is back in IDLE or ENDED with
  // its abort line low.
  task automatic test_step_leave(input step_kind_e kind, input int state, input int leaver);
    /*verilator no_inline_task*/
    logic [3:0] members;
    logic [3:0] remaining;
    int         go_count;
    verdict_e   expected  [NumDomains];
    members = 4'b0110;
    remaining = members & ~(4'b0001 << leaver);
    leave_domain = leaver;
    step_state = state;
    step_verdict = VERDICT_FAIL;
    if (kind == STEP_ERROR) begin
      cfg.status_timeout = 16'd4;
      hold_cpl[leaver] = 1'b1;
    end
    iso_cycles[1] = 30;
    iso_cycles[2] = 45;
    step_kind = kind;
    put_logic_desc(0, 0, members, 8'd20, 8, 1, 2, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    expect_after_step(remaining, "member leaving at a group step");
    expected = all_pass;
    expected[leaver] = (kind == STEP_ERROR) ? VERDICT_ERROR : step_verdict;
    expect_members(members, expected, "member leaving at a group step");
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    for (int d = 0; d < NumDomains; d++)
    if (remaining[d]) expect_tables(d, 0, 8, 4, $sformatf("remaining member %0d", d));
    if (overflows[leaver] != 0) fail("overflow at the member that left");
    go_count = 0;
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.addr == EpGo) begin
        go_count++;
        if (requests[GroupChannel][k].cmd.dst != remaining)
          fail($sformatf("GO to 0x%0h", requests[GroupChannel][k].cmd.dst));
      end
    end
    if (go_count != 1) fail($sformatf("%0d GO requests", go_count));
    foreach (early_go[d]) if (early_go[d] != 0) fail($sformatf("GO before WAIT_GO at %0d", d));
    wait_cycles(200);
    if (ep_state[leaver] != SESS_ENDED && ep_state[leaver] != SESS_IDLE)
      fail($sformatf("member %0d left in state %0d", leaver, ep_state[leaver]));
    if (sched_ep_abort != '0) fail($sformatf("abort lines 0x%0h at the end", sched_ep_abort));
  endtask

  // A program abort meets the GO condition, alone or with a member leaving in
  // the same cycle by a link error on its own channel or by a tagged ENDED
  // with PASS. GO is not sent and no group request is formed from then on.
  // The other member reports ABORT, the member that ended ABORT and the one
  // with the link error ERROR, and the next program passes.
  task automatic test_abort_at_go(input step_kind_e kind);
    /*verilator no_inline_task*/
    logic [3:0] members;
    int         abort_next;
    int         sent_before;
    members = 4'b0110;
    leave_domain = 2;
    step_at_abort = 1'b1;
    step_verdict = VERDICT_PASS;
    if (kind == STEP_ERROR) begin
      cfg.status_timeout = 16'd20;
      hold_cpl[2] = 1'b1;
    end
    iso_cycles[1] = 30;
    iso_cycles[2] = 45;
    step_kind = kind;
    put_logic_desc(0, 0, members, 8'd20, 12, 1, 1, 1'b1);
    start_program();

    // The abort line of the program rises with the GO condition, one cycle
    // after the last member's WAIT_GO status is presented
    while (results.size() == 0 &&
           !(host_sched_status_valid[2] && host_sched_status[2].state == SESS_WAIT_GO))
      @(negedge clk);
    sw_abort_p = 1'b1;
    @(negedge clk);
    sw_abort_p = 1'b0;
    if (!(u_dut.prog_ctx_abort && int'(u_dut.u_group.state_q) == 5 && u_dut.u_group.go_ready))
      fail("the abort did not meet the GO condition");
    abort_next = requests[GroupChannel].size() +
                 int'(open_valid[GroupChannel] || group_host_req_valid);
    wait_program(1);
    if (kind != STEP_NONE && !step_given) fail("the leave was not given with the abort");
    if (results.size() != 1 || results[0] != PROG_ABORTED) fail("program result");
    if (requests[GroupChannel].size() != abort_next)
      fail($sformatf(
           "%0d group requests formed from the abort on", requests[GroupChannel].size() - abort_next));
    for (int k = 0; k < requests[GroupChannel].size(); k++)
    if (requests[GroupChannel][k].cmd.addr == EpGo) fail("GO sent with the abort");
    expect_count(1, VERDICT_ABORT, 1, "member still in the group");
    if (kind == STEP_ERROR) begin
      expect_count(2, VERDICT_ERROR, 1, "member with a link error at the abort");
    end else begin
      expect_count(2, VERDICT_ABORT, 1, "member leaving with the abort");
    end
    if (events.size() != 2) fail($sformatf("%0d events", events.size()));
    wait_cycles(100);
    if (group_status.active) fail("group context active after the abort");
    if (sched_ep_abort != '0) fail($sformatf("abort lines 0x%0h after the abort", sched_ep_abort));
    for (int d = 1; d <= 2; d++) begin
      if (ep_state[d] != SESS_ENDED && ep_state[d] != SESS_IDLE)
        fail($sformatf("member %0d left in state %0d", d, ep_state[d]));
    end
    sent_before = requests[GroupChannel].size();
    hold_cpl[2] = 1'b0;
    put_logic_desc(1, 2, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    cfg.program_base[TRIG_SW] = ProgramBase + 32'd64;
    start_program();
    wait_program(2);
    expect_event(2, 2, VERDICT_PASS, "ordinary descriptor after the abort");
    if (requests[GroupChannel].size() != sent_before) fail("group request after the abort");
  endtask

  // In a group of two, one member's poll fails with link_error in the cycle
  // after the group START is formed, so the START still names it. Its
  // abort line is up when the START arrives, so its endpoint drops the
  // START with OK and is never isolated. The group completion carries no
  // error, GO goes to the other member alone, which passes, and the member
  // that left reports ERROR.
  task automatic test_leave_after_start();
    /*verilator no_inline_task*/
    logic [3:0] members;
    int         start_index;
    int         go_count;
    members = 4'b0110;
    leave_domain = 2;
    cfg.status_timeout = 16'd20;
    hold_cpl[2] = 1'b1;
    step_state = 5;
    step_on_entry = 1'b1;
    step_kind = STEP_ERROR;
    put_logic_desc(0, 0, members, 8'd20, 6, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    wait_program(1);
    if (!step_given) begin
      fail("the leave was not given after the START");
      return;
    end
    start_index = -1;
    for (int k = 0; k < requests[GroupChannel].size(); k++)
    if (requests[GroupChannel][k].cmd.addr == EpCtrl && start_index < 0) start_index = k;
    if (start_index < 0 || start_index >= step_next)
      fail("no group START formed before the leave");
    else if (requests[GroupChannel][start_index].cmd.dst != members)
      fail($sformatf("START to 0x%0h", requests[GroupChannel][start_index].cmd.dst));
    if (refused_starts[2] != 0) fail($sformatf("%0d STARTs refused at member 2", refused_starts[2]));
    if (dropped_starts[2] != 1) fail($sformatf("%0d STARTs dropped at member 2", dropped_starts[2]));
    go_count = 0;
    for (int k = 0; k < requests[GroupChannel].size(); k++)
    if (requests[GroupChannel][k].cmd.addr == EpGo) begin
      go_count++;
      if (requests[GroupChannel][k].cmd.dst != 4'b0010)
        fail($sformatf("GO to 0x%0h", requests[GroupChannel][k].cmd.dst));
    end
    if (go_count != 1) fail($sformatf("%0d GO requests", go_count));
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[2] = VERDICT_ERROR;
      expect_members(members, expected, "member leaving after the START");
    end
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    wait_cycles(200);
    for (int d = 1; d <= 2; d++) begin
      if (ep_state[d] != SESS_ENDED && ep_state[d] != SESS_IDLE)
        fail($sformatf("member %0d left in state %0d", d, ep_state[d]));
    end
    if (sched_ep_abort != '0) fail($sformatf("abort lines 0x%0h at the end", sched_ep_abort));
  endtask

  // rst_n asserts in the cycle a member's tagged ENDED arrives at a refill.
  // Out of reset GROUP_STATUS is zero, no request is offered and no abort
  // line is high, and a program started at once runs the same group again
  // with every member in it.
  task automatic test_reset_leave();
    /*verilator no_inline_task*/
    logic [3:0] members;
    members = 4'b0110;
    leave_domain = 2;
    step_state = 6;
    step_reset = 1'b1;
    step_verdict = VERDICT_ERROR;
    put_logic_desc(0, 0, members, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    while (ep_seeds_used[2] < 3 && results.size() == 0) @(posedge clk);
    step_kind = STEP_ENDED;
    while (!step_given && results.size() == 0) @(posedge clk);
    if (!step_given) begin
      fail("rst_n was not given with the leave");
      return;
    end
    step_kind = STEP_NONE;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    reset_records();
    while (cycle < release_cycle + 2) begin
      @(negedge clk);
      if (group_status != '0) fail("GROUP_STATUS not zero out of reset");
      if (group_host_req_valid || chan_host_req_valid != '0) fail("request offered out of reset");
      if (sched_ep_abort != '0) fail("abort line high out of reset");
    end
    start_program();
    wait_program(1);
    expect_members(members, all_pass, "group after the reset");
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    expect_group_setup(0, members, "group after the reset");
    for (int k = 0; k < requests[GroupChannel].size(); k++) begin
      if (requests[GroupChannel][k].cmd.dst != members)
        fail($sformatf("request %0d after the reset to 0x%0h", k, requests[GroupChannel][k].cmd.dst));
    end
    expect_reads_once(0, "group tables after the reset");
    expect_tables(1, 0, 10, 10, "member 1 after the reset");
    expect_tables(2, 0, 10, 10, "member 2 after the reset");
  endtask

  // The group channel refuses beats in a fixed pattern. Every request keeps
  // its beats in order with len equal to its payload, and every member
  // applies every entry once and passes.
  task automatic test_backpressure();
    /*verilator no_inline_task*/
    group_stall = 1'b1;
    for (int d = 0; d < NumDomains; d++) iso_cycles[d] = 10 + 13 * d;
    put_logic_desc(0, 0, 4'b0111, 8'd20, 12, 1, 2, 1'b0);
    put_logic_desc(1, 3, 4'b0000, 8'd20, 4, 1, 4, 1'b1);
    start_program();
    wait_program(1);
    expect_members(4'b0111, all_pass, "group under backpressure");
    expect_count(3, VERDICT_PASS, 1, "ordinary descriptor beside the group");
    expect_group_setup(0, 4'b0111, "group under backpressure");
    expect_reads_once(0, "group tables under backpressure");
    for (int d = 0; d < 3; d++) begin
      expect_tables(d, 0, 12, 6, $sformatf("member %0d under backpressure", d));
      if (overflows[d] != 0) fail($sformatf("overflow at member %0d", d));
    end
    if (group_refused_beats == 0) fail("no group beat was refused");
  endtask

  // A member's tagged ENDED arrives in the cycle a refill would be formed
  // while the group channel refuses beats
  task automatic test_backpressure_ended();
    /*verilator no_inline_task*/
    group_stall = 1'b1;
    leave_domain = 2;
    step_state = 6;
    step_verdict = VERDICT_ERROR;
    put_logic_desc(0, 0, 4'b0110, 8'd20, 10, 1, 1, 1'b0);
    put_logic_desc(1, 0, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    start_program();
    while (ep_seeds_used[2] < 3 && results.size() == 0) @(posedge clk);
    step_kind = STEP_ENDED;
    wait_program(1);
    expect_after_step(4'b0010, "member ending at a refill under backpressure");
    begin
      verdict_e expected[NumDomains];
      expected = all_pass;
      expected[2] = VERDICT_ERROR;
      expect_members(4'b0110, expected, "member ending at a refill under backpressure");
    end
    expect_count(0, VERDICT_PASS, 1, "ordinary descriptor after the group");
    expect_tables(1, 0, 10, 10, "remaining member under backpressure");
    if (group_refused_beats == 0) fail("no group beat was refused");
  endtask

  // ==========================================================================
  // Status poll spacing
  // ==========================================================================

  localparam int PollTimeout = 8;

  int unsigned polls_seen [NumDomains];
  int unsigned early_words[NumDomains];
  int unsigned early_polls[NumDomains];

  // A READ of EP_STATUS on a member's channel may leave only once
  // STATUS_TIMEOUT cycles have passed without a status word carrying the tag
  // of the group START. Words and polls before the START completion are
  // counted separately.
  task automatic watch_member_polls(input int d);
    /*verilator no_inline_task*/
    bit              member_first;
    bit              group_first;
    bit              ctrl_next;
    bit              started;
    bit              start_done;
    bit              word_seen;
    int unsigned     word_at;
    int unsigned     group_sent;
    int unsigned     group_completed;
    int unsigned     start_request;
    logic [TagW-1:0] tag;
    chan_cmd_t       cmd;
    ep_ctrl_t        ctrl;
    member_first = 1'b1;
    group_first = 1'b1;
    ctrl_next = 1'b0;
    started = 1'b0;
    start_done = 1'b0;
    word_seen = 1'b0;
    word_at = 0;
    group_sent = 0;
    group_completed = 0;
    start_request = 0;
    tag = '0;
    forever begin
      @(posedge clk);
      if (host_group_cpl_valid) group_completed++;
      if (started && group_completed > start_request) start_done = 1'b1;
      if (group_host_req_valid && host_group_req_ready) begin
        ctrl = ep_ctrl_t'(group_host_req_data);
        if (ctrl_next && ctrl.start) begin
          tag = ctrl.tag;
          started = 1'b1;
          start_done = 1'b0;
          word_seen = 1'b0;
          start_request = group_sent - 1;
        end
        ctrl_next = 1'b0;
        if (group_first) begin
          cmd = chan_cmd_t'(group_host_req_data);
          group_sent++;
          ctrl_next = (cmd.addr == EpCtrl) && cmd.dst[d];
        end
        group_first = group_host_req_last;
      end
      if (chan_host_req_valid[d]) begin
        if (member_first) begin
          cmd = chan_cmd_t'(chan_host_req_data[d]);
          if (cmd.op == OP_READ && cmd.addr == EpStatus) begin
            polls_seen[d]++;
            if (started && !start_done) early_polls[d]++;
            if (word_seen && cycle - word_at <= int'(cfg.status_timeout))
              fail($sformatf("member %0d: status poll %0d cycles after a tagged word", d,
                             cycle - word_at));
          end
        end
        member_first = chan_host_req_last[d];
      end
      if (started && host_sched_status_valid[d] && host_sched_status[d].tag == tag) begin
        word_seen = 1'b1;
        word_at = cycle;
        if (!start_done) early_words[d]++;
      end
    end
  endtask

  // A group of two members with a short STATUS_TIMEOUT and a group START
  // completion that comes long after it. The members report isolation, WAIT_GO
  // and two more words before the completion, and poll from admission on, but
  // never within the timeout of a tagged word. An ordinary descriptor follows.
  task automatic test_member_status_early();
    /*verilator no_inline_task*/
    int unsigned limit;
    cfg.status_timeout = 16'(PollTimeout);
    group_start_cpl_latency = 10 * PollTimeout;
    iso_cycles[1] = 2 * PollTimeout + 3;
    iso_cycles[2] = 5 * PollTimeout;
    put_logic_desc(0, 1, 4'b0110, 8'd20, 4, 1, 2, 1'b0);
    put_logic_desc(1, 3, 4'b0000, 8'd20, 3, 1, 1, 1'b1);
    fork
      watch_member_polls(1);
      watch_member_polls(2);
    join_none
    start_program();

    // two more words of each member before the START completion
    limit = cycle + 20000;
    while (ep_state[2] != SESS_ISOLATE && cycle < limit) @(posedge clk);
    for (int n = 0; n < 2; n++) begin
      wait_cycles(3 * PollTimeout / 2);
      send_status(1);
      send_status(2);
    end
    wait_program(1);
    wait_cycles(20);

    expect_members(4'b0110, all_pass, "members with early status words");
    expect_count(3, VERDICT_PASS, 1, "ordinary descriptor after the group");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program result");
    expect_group_setup(0, 4'b0110, "members with early status words");
    for (int d = 1; d <= 2; d++) begin
      expect_tables(d, 0, 4, 2, $sformatf("member %0d", d));
      expect_quiet_member(d, "members with early status words");
      if (early_words[d] < 3)
        fail($sformatf("member %0d: %0d tagged words before the START completion", d,
                       early_words[d]));
      if (early_polls[d] == 0) fail($sformatf("member %0d: no poll before the START completion", d));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string test_name;

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b1;
    abort_req = 1'b0;
    sw_start_p = 1'b0;
    dom_pwr_on = '1;
    dom_repair_done = '1;
    group_fail_at = -1;
    group_start_cpl_latency = CplLatency;
    group_fail_code = RESP_OK;
    group_link_errors = 0;
    leave_armed = 1'b0;
    leave_with_start = 1'b0;
    leave_cycle = 0;
    leave_domain = 0;
    ended_armed = 1'b0;
    ended_cycle = 0;
    ended_next = 0;
    chan_quiet_q = '1;
    group_entry_q = '0;
    group_quiet_q = 1'b1;
    ep_idle_q = '1;
    group_stall = 1'b0;
    group_refused_beats = 0;
    step_kind = STEP_NONE;
    step_state = 0;
    step_at_abort = 1'b0;
    step_on_entry = 1'b0;
    step_reset = 1'b0;
    step_verdict = VERDICT_NONE;
    step_given = 1'b0;
    step_cycle = 0;
    step_next = 0;
    for (int d = 0; d < NumDomains; d++) begin
      ep_state[d] = SESS_IDLE;
      ep_tag[d] = '0;
      ep_verdict[d] = VERDICT_NONE;
      ep_member_flag[d] = 1'b0;
      ep_seeds[d] = 0;
      ep_goldens[d] = 0;
      ep_seeds_used[d] = 0;
      ep_goldens_used[d] = 0;
      ep_reseed[d] = 1;
      ep_window[d] = 1;
      ep_patterns[d] = 1;
      iso_cycles[d] = 12;
      pattern_cycles[d] = 40;
      iso_error[d] = 1'b0;
      end_error_after[d] = 0;
      overflows[d] = 0;
      early_go[d] = 0;
      cfg_in_group[d] = 0;
      link_broken[d] = 1'b0;
      hold_cpl[d] = 1'b0;
      ep_next_index[d] = 0;
      ep_failed[d] = 1'b0;
      for (int w = 0; w < 64; w++) fail_window[d][w] = 1'b0;
      ep_chain[d] = 1'b0;
      ended_status_at[d] = 0;
      last_status[d] = '0;
      polls_seen[d] = 0;
      early_words[d] = 0;
      early_polls[d] = 0;
    end
    cfg = '0;
    cfg.trigger_enable = 4'b0001;
    cfg.program_base[TRIG_SW] = ProgramBase;
    cfg.budget = 10'd100;
    cfg.handshake_timeout = 16'h0123;
    cfg.status_timeout = 16'd400;
    cfg.repair_weight = 8'd16;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream4";
    if (test_name == "memory_unrepaired") begin
      cfg.repair_auto_enable = 4'b1000;
      dom_repair_done = 4'b0111;
    end

    apply_reset();
    reset_records();

    case (test_name)
      "stream2":           test_stream(4'b1001);
      "stream3":           test_stream(4'b1110);
      "stream4":           test_stream(4'b1111);
      "slowest":           test_slowest();
      "left_go":           test_left_go();
      "leave3":            test_leave(4'b0111, 2);
      "leave2":            test_leave(4'b0011, 1);
      "leave_broken":      test_leave_broken();
      "skips":             test_skips();
      "link_error":        test_group_error("link");
      "code_error":        test_group_error("code");
      "axi_error":         test_group_error("axi");
      "power_loss":        test_group_error("power");
      "abort_setup":       test_abort(0);
      "abort_run":         test_abort(1);
      "memory":            test_memory();
      "memory_unrepaired": test_memory_unrepaired();
      "budget_wait":       test_budget_wait();
      "leave_lead":        test_leave_lead();
      "fail_drain":        test_fail_drain();
      "chain_member":      test_chain_member();
      "leave_at_start":    test_leave_at_start(1'b0);
      "leave_with_start":  test_leave_at_start(1'b1);
      "ended_refill":      test_ended_refill();
      "leave_in_mask":     test_step_leave(STEP_ERROR, 2, 2);
      "lead_leave_in_mask": test_step_leave(STEP_ERROR, 2, 1);
      "leave_in_preload":  test_step_leave(STEP_ERROR, 3, 2);
      "leave_at_go":       test_step_leave(STEP_ERROR, 5, 2);
      "ended_at_go":       test_step_leave(STEP_ENDED, 5, 2);
      "abort_at_go":       test_abort_at_go(STEP_NONE);
      "abort_leave_at_go": test_abort_at_go(STEP_ERROR);
      "abort_ended_at_go": test_abort_at_go(STEP_ENDED);
      "leave_after_start": test_leave_after_start();
      "reset_leave":       test_reset_leave();
      "backpressure":      test_backpressure();
      "member_status_early": test_member_status_early();
      "backpressure_ended": test_backpressure_ended();
      "memory_backpressure": begin
        group_stall = 1'b1;
        test_memory();
      end
      default:             fail($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
