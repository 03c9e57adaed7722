// ============================================================================
// tb_sched.sv
// Scheduler testbench for memory sessions, repairs and launch modes
// ============================================================================

`timescale 1ns / 1ps

module tb_sched
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [NumDomains-1:0] ScanEnOneCycle = '1
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned CplLatency = 6;
  localparam int unsigned EndedDelay = 40;
  localparam int unsigned ReadGap = 3;
  localparam logic [31:0] RepairBase = 32'h0001_0F00;
  localparam logic [31:0] ProgramBase = 32'h0002_0000;
  localparam logic [31:0] SetupBase = 32'h0003_0040;
  localparam logic [31:0] SeedBase = 32'h0004_0000;
  localparam logic [31:0] GoldenBase = 32'h0005_0000;
  localparam logic [31:0] MaskBase = 32'h0006_0000;
  localparam logic [31:0] ChainBase = 32'h0007_0000;
  localparam int unsigned AbortCycles = 20;

  `include "tb_sched_harness.svh"

  // ==========================================================================
  // Reference CRC-32, byte at a time from the IEEE 802.3 definition
  // ==========================================================================

  function automatic logic [31:0] crc32_bytes(input logic [7:0] bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[n]) begin
      crc = crc ^ 32'(bytes[n]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Ring host and endpoints
  // ==========================================================================

  // Every request is recorded whole with the cycle of its last beat and of
  // its completion, answered in order after a fixed latency, and a START
  // brings a tagged ENDED status word after a delay
  typedef struct {
    chan_cmd_t   cmd;
    logic [31:0] payload[$];
    int unsigned at;
    int unsigned done_at;
    bit          head_valid;
  } request_t;

  // Fail FIFO of an endpoint, shown at EP_FAIL_HEAD0 to 3 and EP_CHAIN0 to 15
  typedef struct {
    int unsigned          window;
    logic [15:0]          pattern;
    logic [63:0]          signature;
    logic [7:0]           index;
    bit                   chain;
    logic [NumChains-1:0] vector;
  } ep_fail_t;

  request_t    requests[NumDomains][$];
  chan_cpl_t   cpl_queue[NumDomains][$];
  int unsigned cpl_due[NumDomains][$];
  status_word_t ended_word[NumDomains];
  verdict_e    ended_verdict[NumDomains];
  logic [NumMemories-1:0] ended_flags[NumDomains];
  int unsigned ended_at[NumDomains];
  bit          ended_armed[NumDomains];
  bit          ended_hold[NumDomains];
  status_word_t last_status[NumDomains];
  request_t    open_request[NumDomains];
  bit          open_valid[NumDomains];
  int unsigned cpl_request[NumDomains][$];
  ep_fail_t    ep_fifo[NumDomains][$];
  logic [7:0]  ep_next_index[NumDomains];
  logic [TagW-1:0] ep_tag[NumDomains];
  status_word_t status_queue[NumDomains][$];
  int unsigned chain_cpl_latency;
  int unsigned start_cpl_latency;
  bit          chain_link_error[NumDomains];

  // An endpoint busy with a session that the scheduler did not start ends it
  // after AbortCycles cycles of its abort line
  logic [NumDomains-1:0] ep_busy;
  int unsigned           abort_seen[NumDomains];

  assign ep_sched_idle = ~ep_busy;

  // No group channel
  assign host_group_req_ready = 1'b1;
  assign host_group_cpl_valid = 1'b0;
  assign host_group_cpl = '0;
  assign host_sched_group_idle = 1'b1;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      host_sched_idle[d] = (cpl_queue[d].size() == 0) && !open_valid[d];
    end
  end

  task automatic take_request(input int d, input request_t request);
    /*verilator no_inline_task*/
    chan_cpl_t cpl;
    int unsigned latency;
    cpl = '0;
    cpl.op = request.cmd.op;
    cpl.code = RESP_OK;
    latency = CplLatency;
    request.at = cycle;
    request.done_at = 0;
    request.head_valid = 1'b0;
    if (request.cmd.op == OP_READ) begin
      if (request.cmd.addr == EpStatus) cpl.rdata[0] = last_status[d];
      if (request.cmd.addr == EpFailHead && ep_fifo[d].size() != 0) begin
        ep_fail_t head;
        head = ep_fifo[d][0];
        cpl.rdata[0] = {1'b1, 2'b00, head.chain, 4'b0, head.index, 16'(head.window)};
        cpl.rdata[1] = {12'b0, 4'(ep_fifo[d].size()), head.pattern};
        cpl.rdata[2] = head.signature[31:0];
        cpl.rdata[3] = head.signature[63:32];
        request.head_valid = 1'b1;
      end
      if (request.cmd.addr[10:4] == EpChainBase[10:4]) begin
        latency = chain_cpl_latency;
        cpl.link_error = chain_link_error[d];
        if (ep_fifo[d].size() != 0 && ep_fifo[d][0].chain && !chain_link_error[d]) begin
          for (int w = 0; w < MaxReadLen; w++)
            cpl.rdata[w] = ep_fifo[d][0].vector[32*(int'(request.cmd.addr[3:0]) + w)+:32];
        end
      end
    end
    if (request.cmd.op == OP_WRITE && request.cmd.addr == EpFailRemove) begin
      if (ep_fifo[d].size() != 0 && ep_fifo[d][0].index == request.payload[0][7:0])
        void'(ep_fifo[d].pop_front());
    end
    requests[d].push_back(request);
    if (request.cmd.op == OP_WRITE && request.cmd.addr == EpCtrl) begin
      ep_ctrl_t ctrl;
      ctrl = ep_ctrl_t'(request.payload[0]);
      if (ctrl.start) begin
        status_word_t word;
        latency = start_cpl_latency;
        ep_tag[d] = ctrl.tag;
        ep_fifo[d].delete();
        word = '0;
        word.tag = ctrl.tag;
        word.state = SESS_ENDED;
        word.verdict = ended_verdict[d];
        word.seeds_used_low = ended_flags[d][3:0];
        word.goldens_used_low = ended_flags[d][7:4];
        ended_word[d] = word;
        ended_at[d] = cycle + EndedDelay;
        ended_armed[d] = 1'b1;
      end
    end
    cpl_queue[d].push_back(cpl);
    cpl_due[d].push_back(cycle + latency);
    cpl_request[d].push_back(requests[d].size() - 1);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      host_chan_cpl_valid <= '0;
      host_sched_status_valid <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        open_valid[d] = 1'b0;
        ended_armed[d] = 1'b0;
        cpl_queue[d].delete();
        cpl_due[d].delete();
        cpl_request[d].delete();
        status_queue[d].delete();
      end
    end else begin
      host_chan_cpl_valid <= '0;
      host_sched_status_valid <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        if (chan_host_req_valid[d] && host_chan_req_ready[d]) begin
          if (!open_valid[d]) begin
            open_request[d].cmd = chan_cmd_t'(chan_host_req_data[d]);
            open_request[d].payload.delete();
            open_valid[d] = 1'b1;
          end else begin
            open_request[d].payload.push_back(chan_host_req_data[d]);
          end
          if (chan_host_req_last[d]) begin
            open_valid[d] = 1'b0;
            take_request(d, open_request[d]);
          end
        end
        if (cpl_queue[d].size() != 0 && cpl_due[d][0] <= cycle) begin
          host_chan_cpl_valid[d] <= 1'b1;
          host_chan_cpl[d] <= cpl_queue[d].pop_front();
          void'(cpl_due[d].pop_front());
          requests[d][cpl_request[d].pop_front()].done_at = cycle;
        end else if (status_queue[d].size() != 0) begin
          last_status[d] = status_queue[d].pop_front();
          host_sched_status_valid[d] <= 1'b1;
          host_sched_status[d] <= last_status[d];
        end else if (ended_armed[d] && ended_at[d] <= cycle && !ended_hold[d]) begin
          ended_armed[d] = 1'b0;
          last_status[d] = ended_word[d];
          last_status[d].fail_count = 4'(ep_fifo[d].size());
          host_sched_status_valid[d] <= 1'b1;
          host_sched_status[d] <= last_status[d];
        end

        if (ep_busy[d] && sched_ep_abort[d]) begin
          abort_seen[d]++;
          if (abort_seen[d] >= AbortCycles) ep_busy[d] = 1'b0;
        end else begin
          abort_seen[d] = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Reports
  // ==========================================================================

  report_t   repairs[$];
  int        launch_skips;
  report_t   flag_reports[$];
  logic [NumMemories-1:0] flag_values[$];
  int        flag_clears[NumDomains];
  int        repair_done_at[NumDomains];

  always @(posedge clk) begin
    if (rst_n) begin
      take_reports();
      if (launch_skip_p) launch_skips++;
      if (repair_p) begin
        report_t report;
        report.domain = int'(repair_domain);
        report.verdict = repair_verdict;
        repairs.push_back(report);
        // the chain update of a passing repair sets the flag, as the isolation unit does
        if (repair_verdict == VERDICT_PASS) dom_repair_done[repair_domain] <= 1'b1;
      end
      if (mem_flags_p) begin
        report_t report;
        report.domain = int'(mem_flags_domain);
        flag_reports.push_back(report);
        flag_values.push_back(mem_flags);
      end
      for (int d = 0; d < NumDomains; d++) if (mem_flags_clear_p[d]) flag_clears[d]++;
    end
  end

  // ==========================================================================
  // Memory contents
  // ==========================================================================

  logic [7:0] image_bytes[NumDomains][64];
  int         image_len[NumDomains];

  // Repair table entry of a domain, with a good or a corrupted CRC
  task automatic put_entry(input int d, input int length, input bit corrupt);
    /*verilator no_inline_task*/
    logic [7:0] crc_bytes[$];
    logic [31:0] crc;
    logic [31:0] base;
    base = RepairBase + 32'(128 * d);
    image_len[d] = length;
    for (int n = 0; n < 64; n++) image_bytes[d][n] = 8'($urandom);
    crc_bytes = {};
    for (int n = 0; n < 4; n++) crc_bytes.push_back(8'(32'(length) >> (8 * n)));
    for (int n = 0; n < 64; n++) crc_bytes.push_back(image_bytes[d][n]);
    crc = crc32_bytes(crc_bytes);
    if (corrupt) crc = crc ^ 32'h0000_0100;
    mem_words[base] = {crc, 32'(length)};
    for (int n = 1; n < 8; n++) mem_words[base + 32'(8 * n)] = {$urandom, $urandom};
    for (int n = 0; n < 8; n++) begin
      logic [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = image_bytes[d][8*n+b];
      mem_words[base + 32'(64 + 8 * n)] = word;
    end
  endtask

  // MEMORY descriptor n of the program
  task automatic put_memory_desc(input int n, input int d, input int kind, input logic [7:0] weight,
                                 input logic [7:0] mem_enable, input logic [3:0] bg_enable,
                                 input bit last);
    /*verilator no_inline_task*/
    desc_mem_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    word0 = '0;
    word0.domain = DomIdxW'(d);
    word0.kind = desc_kind_e'(kind);
    word0.last = last;
    word0.weight = weight;
    word0.mem_enable = mem_enable;
    word0.bg_enable = bg_enable;
    mem_words[base] = word0;
    for (int k = 1; k < 8; k++) mem_words[base + 32'(8 * k)] = '0;
    mem_words[base + 32'd16] = {32'h0, SetupBase + 32'(64 * n)};
    for (int k = 0; k < 8; k++) mem_words[SetupBase + 32'(64 * n + 8 * k)] = {$urandom, $urandom};
  endtask

  // LOGIC descriptor n of one pattern, its domain or member mask, launch bit
  // and settle, with one seed, one golden and a mask of its own
  task automatic put_logic_desc(input int n, input int d, input logic [3:0] members,
                                input logic [7:0] weight, input bit launch_shift,
                                input logic [1:0] settle, input bit last);
    /*verilator no_inline_task*/
    desc_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    word0 = '0;
    word0.domain = DomIdxW'(d);
    word0.kind = DESC_LOGIC;
    word0.last = last;
    word0.weight = weight;
    word0.pattern_count = 16'd1;
    word0.chain_len_m1 = 8'd31;
    word0.settle = settle;
    word0.launch_shift = launch_shift;
    word0.reseed_interval = 8'd1;
    word0.members = members;
    mem_words[base] = word0;
    for (int k = 1; k < 8; k++) mem_words[base + 32'(8 * k)] = '0;
    mem_words[base + 32'd8]  = 64'd1;
    mem_words[base + 32'd16] = {32'h0, SeedBase + 32'(n * 32'h100)};
    mem_words[base + 32'd24] = {32'h0, GoldenBase + 32'(n * 32'h100)};
    mem_words[base + 32'd32] = {32'h0, MaskBase + 32'(n * 32'h100)};
    mem_words[SeedBase + 32'(n * 32'h100)] = {$urandom, $urandom};
    mem_words[SeedBase + 32'(n * 32'h100 + 8)] = {$urandom, $urandom};
    mem_words[GoldenBase + 32'(n * 32'h100)] = {$urandom, $urandom};
    for (int k = 0; k < 8; k++) mem_words[MaskBase + 32'(n * 32'h100 + 8 * k)] = {$urandom, $urandom};
  endtask

  // MEMORY descriptor n with the launch bit (byte 5 bit 6) set
  task automatic put_memory_desc_launch(input int n, input int d, input bit last);
    /*verilator no_inline_task*/
    desc_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    put_memory_desc(n, d, 1, 8'd20, 8'h01, 4'h1, last);
    word0 = desc_word0_t'(mem_words[base]);
    word0.launch_shift = 1'b1;
    mem_words[base] = word0;
  endtask

  // ==========================================================================
  // Checks of the requests of one session
  // ==========================================================================

  task automatic expect_write(input int d, input int index, input logic [10:0] addr,
                              input int words, input string what);
    /*verilator no_inline_task*/
    if (requests[d].size() <= index) begin
      fail($sformatf("%s: domain %0d has %0d requests", what, d, requests[d].size()));
      return;
    end
    if (requests[d][index].cmd.op != OP_WRITE || requests[d][index].cmd.addr != addr ||
        requests[d][index].cmd.len != LenW'(words) || requests[d][index].payload.size() != words)
      fail($sformatf("%s: request %0d op %0h addr 0x%03h len %0d, expected WRITE 0x%03h of %0d",
                     what, index, requests[d][index].cmd.op, requests[d][index].cmd.addr,
                     requests[d][index].cmd.len, addr, words));
  endtask

  task automatic check_repair_requests(input int d, input int first, input logic [TagW-1:0] tag);
    /*verilator no_inline_task*/
    ep_ctrl_t ctrl;
    expect_write(d, first, EpCfg2, 1, "repair configuration");
    if (requests[d][first].payload[0] != {16'h0, cfg.handshake_timeout})
      fail("repair EP_CFG2 value");
    expect_write(d, first + 1, EpRepairImageBase, 16, "repair image");
    for (int w = 0; w < 16; w++) begin
      logic [31:0] expected;
      for (int b = 0; b < 4; b++) expected[8*b+:8] = image_bytes[d][4*w+b];
      if (requests[d][first + 1].payload[w] != expected)
        fail($sformatf("repair image word %0d 0x%08h, expected 0x%08h", w,
                       requests[d][first + 1].payload[w], expected));
    end
    expect_write(d, first + 2, EpRepairLen, 1, "repair length");
    if (requests[d][first + 2].payload[0] != 32'(image_len[d] - 1)) fail("repair length value");
    expect_write(d, first + 3, EpCtrl, 1, "repair start");
    ctrl = ep_ctrl_t'(requests[d][first + 3].payload[0]);
    if (!ctrl.start || ctrl.kind != KIND_REPAIR || ctrl.tag != tag || ctrl.mem_enable != '0 ||
        ctrl.bg_enable != '0)
      fail($sformatf("repair START word 0x%08h", requests[d][first + 3].payload[0]));
  endtask

  task automatic check_memory_requests(input int d, input int first, input int n,
                                       input logic [7:0] mem_enable, input logic [3:0] bg_enable);
    /*verilator no_inline_task*/
    ep_ctrl_t ctrl;
    expect_write(d, first, EpCfg2, 1, "memory configuration");
    expect_write(d, first + 1, EpMemSetupBase, 16, "memory setup");
    for (int w = 0; w < 16; w++) begin
      logic [63:0] word;
      word = mem_words[SetupBase + 32'(64 * n + 8 * (w / 2))];
      if (requests[d][first + 1].payload[w] != word[32*(w%2)+:32])
        fail($sformatf("setup word %0d 0x%08h", w, requests[d][first + 1].payload[w]));
    end
    expect_write(d, first + 2, EpCtrl, 1, "memory start");
    ctrl = ep_ctrl_t'(requests[d][first + 2].payload[0]);
    if (!ctrl.start || ctrl.kind != KIND_MEMORY || ctrl.mem_enable != mem_enable ||
        ctrl.bg_enable != bg_enable)
      fail($sformatf("memory START word 0x%08h", requests[d][first + 2].payload[0]));
  endtask

  task automatic start_program();
    /*verilator no_inline_task*/
    wait_register_ready();
    sw_start_p = 1'b1;
    @(negedge clk);
    sw_start_p = 1'b0;
  endtask

  // REPAIR_REQ comes from the same register stage as CTRL, so its first pulse
  // is no earlier either
  task automatic request_repair(input logic [NumDomains-1:0] domains);
    /*verilator no_inline_task*/
    wait_register_ready();
    repair_req_p = domains;
    @(negedge clk);
    repair_req_p = '0;
  endtask

  task automatic wait_program();
    /*verilator no_inline_task*/
    int unsigned limit;
    limit = cycle + 20000;
    while (results.size() == 0 && cycle < limit) @(posedge clk);
    if (results.size() == 0) fail("program did not end");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Automatic repairs at reset release wait for the fuse shadow, a good entry
  // is loaded and a corrupted one ends with ERROR and nothing on the ring
  task automatic test_repair_boot();
    /*verilator no_inline_task*/
    logic [7:0] check_bytes[$];
    check_bytes = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (crc32_bytes(check_bytes) != 32'hCBF4_3926) fail("reference CRC-32 check value");

    wait_cycles(300);
    if (reads_seen.size() != 0) fail("repair table read before the fuse shadow was valid");
    if (repair_pending != 4'b0011) fail($sformatf("pending 0x%0h at boot", repair_pending));
    fuse_shadow_valid = 1'b1;
    wait_cycles(2000);

    if (reads_seen.size() != 2) fail($sformatf("%0d reads for two repairs", reads_seen.size()));
    foreach (reads_seen[n]) begin
      if (reads_seen[n].addr != RepairBase + 32'(128 * n) || reads_seen[n].beats != 16)
        fail($sformatf("read %0d at 0x%08h of %0d beats", n, reads_seen[n].addr,
                       reads_seen[n].beats));
    end
    if (requests[0].size() != 4) fail($sformatf("%0d requests on domain 0", requests[0].size()));
    else check_repair_requests(0, 0, TagW'(1));
    if (requests[1].size() != 0) fail("ring request for a corrupted repair entry");
    if (repairs.size() != 2) fail($sformatf("%0d repair reports", repairs.size()));
    else begin
      if (repairs[0].domain != 1 || repairs[0].verdict != VERDICT_ERROR)
        fail("corrupted entry not reported first with ERROR");
      if (repairs[1].domain != 0 || repairs[1].verdict != VERDICT_PASS)
        fail("good entry not reported PASS");
    end
    expect_event(0, 1, VERDICT_ERROR, "corrupted entry event");
    expect_event(1, 0, VERDICT_PASS, "good entry event");
    if (repair_pending != '0) fail($sformatf("pending 0x%0h after the repairs", repair_pending));
    if (results.size() != 0) fail("program result from repairs");

    // a software request repairs domain 1 again, with a good entry now
    put_entry(1, 512, 1'b0);
    request_repair(4'b0010);
    wait_cycles(1000);
    if (requests[1].size() != 4) fail($sformatf("%0d requests on domain 1", requests[1].size()));
    else check_repair_requests(1, 0, TagW'(3));
    if (dom_repair_done != 4'b0011) fail("repairs not loaded");
  endtask

  // MEMORY descriptors: skips, the session sequence and the flags
  task automatic test_memory_program();
    /*verilator no_inline_task*/
    ended_verdict[2] = VERDICT_FAIL;
    ended_flags[2] = 8'h5A;
    put_memory_desc(0, 2, 1, 8'd20, 8'h00, 4'h1, 1'b0);
    put_memory_desc(1, 2, 2, 8'd20, 8'h01, 4'h1, 1'b0);
    put_memory_desc(2, 0, 1, 8'd20, 8'h01, 4'h1, 1'b0);
    put_memory_desc(3, 2, 1, 8'd20, 8'hC3, 4'h9, 1'b1);
    fuse_shadow_valid = 1'b1;
    start_program();
    wait_program();
    expect_event(0, 2, VERDICT_ERROR, "zero memory mask");
    expect_event(1, 2, VERDICT_ERROR, "kind 2");
    expect_event(2, 0, VERDICT_ERROR, "domain with automatic repair and no repair loaded");
    expect_event(3, 2, VERDICT_FAIL, "memory session");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    if (requests[2].size() != 3) fail($sformatf("%0d requests on domain 2", requests[2].size()));
    else check_memory_requests(2, 0, 3, 8'hC3, 4'h9);
    if (requests[0].size() != 0) fail("requests on the skipped domain");
    if (flag_reports.size() != 1 || flag_reports[0].domain != 2 || flag_values[0] != 8'h5A)
      fail("memory flags report");
    if (flag_clears[2] != 1 || flag_clears[0] != 0) fail("memory flags clear at admission");
  endtask

  // A MEMORY descriptor waits for the pending repair of its domain, which is
  // admitted first and does not count toward the program result
  task automatic test_memory_after_repair();
    /*verilator no_inline_task*/
    ended_verdict[0] = VERDICT_PASS;
    ended_flags[0] = 8'h00;
    put_memory_desc(0, 0, 1, 8'd30, 8'h01, 4'h1, 1'b1);
    fuse_shadow_valid = 1'b1;
    start_program();
    wait_program();
    expect_event(0, 0, VERDICT_PASS, "repair before the memory session");
    expect_event(1, 0, VERDICT_PASS, "memory session after the repair");
    if (repairs.size() != 1) fail("repair not reported once");
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program result");
    if (requests[0].size() != 7) fail($sformatf("%0d requests on domain 0", requests[0].size()));
    else begin
      check_repair_requests(0, 0, TagW'(1));
      check_memory_requests(0, 4, 0, 8'h01, 4'h1);
    end
  endtask

  // A software request during the domain's repair is served after it
  task automatic test_repair_again();
    /*verilator no_inline_task*/
    fuse_shadow_valid = 1'b1;
    request_repair(4'b0100);
    while (requests[2].size() < 2) @(posedge clk);
    request_repair(4'b0100);
    wait_cycles(2000);
    if (repairs.size() != 2) fail($sformatf("%0d repairs for two requests", repairs.size()));
    if (requests[2].size() != 8) fail($sformatf("%0d requests on domain 2", requests[2].size()));
    else begin
      check_repair_requests(2, 0, TagW'(1));
      check_repair_requests(2, 4, TagW'(2));
    end
    if (repair_pending != '0) fail("request pending after both repairs");
  endtask

  // A domain that loses power is repaired again when it returns
  task automatic test_power_return();
    int unsigned pulses;
    fuse_shadow_valid = 1'b1;
    wait_cycles(300);
    if (repairs.size() != 0 || reads_seen.size() != 0) fail("repair of a loaded domain at boot");
    pulses = 0;
    @(negedge clk);
    dom_pwr_on[3] = 1'b0;
    dom_repair_done[3] = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (power_return_p != '0) pulses++;
    end
    dom_pwr_on[3] = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (power_return_p != '0) begin
        pulses++;
        if (power_return_p != 4'b1000) fail("power return of another domain");
      end
    end
    if (pulses != 1) fail($sformatf("%0d power return pulses", pulses));
    wait_cycles(1000);
    if (repairs.size() != 1 || repairs[0].domain != 3 || repairs[0].verdict != VERDICT_PASS)
      fail("repair after the power return");
    if (requests[3].size() != 4) fail($sformatf("%0d requests on domain 3", requests[3].size()));
    else check_repair_requests(3, 0, TagW'(1));
    if (dom_repair_done != 4'b1111) fail("repair not loaded after the power return");
  endtask

  // A program abort aborts a running repair, whose request stays pending and
  // is served again once the program has ended
  task automatic test_repair_abort();
    /*verilator no_inline_task*/
    fuse_shadow_valid = 1'b1;
    ended_hold[0] = 1'b1;
    ended_hold[1] = 1'b1;
    put_memory_desc(0, 1, 1, 8'd20, 8'h0F, 4'h3, 1'b1);
    request_repair(4'b0001);
    while (requests[0].size() < 4) @(posedge clk);
    start_program();
    while (requests[1].size() < 3) @(posedge clk);
    wait_cycles(20);
    if (events.size() != 0) fail("report before the abort");
    @(negedge clk);
    sw_abort_p = 1'b1;
    @(negedge clk);
    sw_abort_p = 1'b0;
    ended_hold[0] = 1'b0;
    ended_hold[1] = 1'b0;
    wait_program();
    wait_cycles(1000);
    if (results.size() != 1 || results[0] != PROG_ABORTED) fail("program result after the abort");
    if (events.size() != 3) fail($sformatf("%0d events", events.size()));
    else begin
      expect_event(0, 0, VERDICT_ABORT, "aborted repair");
      expect_event(1, 1, VERDICT_ABORT, "aborted memory session");
      expect_event(2, 0, VERDICT_PASS, "repair served again");
    end
    if (repairs.size() != 2) fail($sformatf("%0d repair reports", repairs.size()));
    if (requests[0].size() != 8) fail($sformatf("%0d requests on domain 0", requests[0].size()));
    else check_repair_requests(0, 4, TagW'(3));
    if (repair_pending != '0) fail("request pending after the second repair");
  endtask

  // A read error, a length above 512 and a length of exactly 512
  task automatic test_entry_errors();
    /*verilator no_inline_task*/
    put_entry(0, 300, 1'b0);
    mem_error[RepairBase + 32'd72] = 1'b1;
    put_entry(1, 513, 1'b0);
    put_entry(2, 512, 1'b0);
    fuse_shadow_valid = 1'b1;
    request_repair(4'b0111);
    wait_cycles(1500);
    if (requests[0].size() != 0 || requests[1].size() != 0) fail("ring request for a bad entry");
    if (requests[2].size() != 4) fail($sformatf("%0d requests on domain 2", requests[2].size()));
    else check_repair_requests(2, 0, TagW'(3));
    if (repairs.size() != 3) fail($sformatf("%0d repair reports", repairs.size()));
    foreach (repairs[n]) begin
      if (repairs[n].verdict != ((repairs[n].domain == 2) ? VERDICT_PASS : VERDICT_ERROR))
        fail($sformatf("repair of domain %0d verdict %0d", repairs[n].domain,
                       repairs[n].verdict));
    end
    if (repair_pending != '0) fail("request pending after the entries were refused");
    if (reads_seen.size() != 3) fail($sformatf("%0d reads for three entries", reads_seen.size()));
  endtask

  // Power flags that rise in the first cycles after the reset release, as they
  // do when the cluster resets end, are no power return. A flag still low
  // after them and rising later is one.
  task automatic test_power_settle();
    /*verilator no_inline_task*/
    int unsigned pulses;
    pulses = 0;
    fuse_shadow_valid = 1'b1;
    for (int n = 1; n <= 30; n++) begin
      @(negedge clk);
      if (power_return_p != '0) begin
        pulses++;
        if (power_return_p != 4'b1000)
          fail($sformatf("power return 0x%0h at %0d cycles after the release", power_return_p, n));
      end
      if (n == 3) dom_pwr_on[2] = 1'b1;
      if (n == 6) dom_pwr_on[1] = 1'b1;
      if (n == 20) dom_pwr_on[3] = 1'b1;
    end
    if (pulses != 1) fail($sformatf("%0d power return pulses", pulses));
    wait_cycles(1000);
    if (repairs.size() != 1 || repairs[0].domain != 3 || repairs[0].verdict != VERDICT_PASS)
      fail("repair after the late power rise");
    if (requests[1].size() != 0 || requests[2].size() != 0) fail("repair of a domain at reset");
  endtask

  // A program ends while a repair beside it still runs, because repairs are
  // not part of programs
  task automatic test_program_beside_repair();
    /*verilator no_inline_task*/
    fuse_shadow_valid = 1'b1;
    ended_hold[0] = 1'b1;
    put_memory_desc(0, 1, 1, 8'd20, 8'h0F, 4'h3, 1'b1);
    request_repair(4'b0001);
    while (requests[0].size() < 4) @(posedge clk);
    start_program();
    wait_program();
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program result beside the repair");
    if (repairs.size() != 0) fail("repair reported before the program ended");
    if (events.size() != 1) fail($sformatf("%0d events at the program end", events.size()));
    else expect_event(0, 1, VERDICT_PASS, "memory session beside the repair");
    wait_cycles(20);
    ended_hold[0] = 1'b0;
    wait_cycles(200);
    if (repairs.size() != 1 || repairs[0].domain != 0 || repairs[0].verdict != VERDICT_PASS)
      fail("repair after the program");
    if (results.size() != 1) fail("second program result");
  endtask

  // The power of a domain drops around the arrival of the tagged ENDED word of
  // its MEMORY session. Offset is the cycle in which the scheduler sees the
  // power low, counted from the cycle in which it sees the word.
  task automatic test_flags_power(input int offset);
    /*verilator no_inline_task*/
    int       release_at;
    int       drop_at;
    verdict_e expected;
    ended_verdict[2] = VERDICT_FAIL;
    ended_flags[2] = 8'hA6;
    ended_hold[2] = 1'b1;
    put_memory_desc(0, 2, 1, 8'd20, 8'h0F, 4'h3, 1'b1);
    start_program();
    while (requests[2].size() < 3) @(posedge clk);
    wait_cycles(EndedDelay + 10);
    if (events.size() != 0 || flag_reports.size() != 0) fail("report before the ENDED word");

    // A release at one negedge is seen one cycle later than a drop there
    release_at = (offset < -1) ? -offset - 1 : 0;
    drop_at = release_at + offset + 1;
    for (int n = 0; n <= ((release_at > drop_at) ? release_at : drop_at); n++) begin
      @(negedge clk);
      if (n == release_at) ended_hold[2] = 1'b0;
      if (n == drop_at) dom_pwr_on[2] = 1'b0;
    end
    wait_program();
    wait_cycles(50);

    expected = (offset > 0) ? VERDICT_FAIL : VERDICT_ERROR;
    if (events.size() != 1) fail($sformatf("%0d events", events.size()));
    else expect_event(0, 2, expected, "memory session with the power drop");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    if (flag_reports.size() != 1) fail($sformatf("%0d memory flags reports", flag_reports.size()));
    else if (flag_reports[0].domain != 2 || flag_values[0] != 8'hA6)
      fail($sformatf("memory flags of domain %0d 0x%02h, expected domain 2 0x%02h",
                     flag_reports[0].domain, flag_values[0], 8'hA6));
    if (flag_clears[2] != 1) fail("memory flags clear at admission");
    dom_pwr_on[2] = 1'b1;
  endtask

  // BUDGET is lowered below the weight of the first session at the edge that
  // ends its decision cycle, as the register block writes it, while no weight
  // is held. The session runs on under the old budget, and the next
  // descriptor, heavier than the new budget, is skipped with ERROR while it
  // runs.
  task automatic test_budget_drop_idle();
    /*verilator no_inline_task*/
    put_memory_desc(0, 1, 1, 8'd20, 8'h01, 4'h1, 1'b0);
    put_memory_desc(1, 2, 1, 8'd20, 8'h01, 4'h1, 1'b1);
    fuse_shadow_valid = 1'b1;
    start_program();
    do @(negedge clk); while (!u_dut.u_admit.head_admit && results.size() == 0);
    @(posedge clk);
    cfg.budget <= 10'd10;

    // The start pulse cycle shows the lower budget with nothing held yet
    @(negedge clk);
    if (u_dut.admit_ctx_start_p != 4'b0010 || cfg.budget != 10'd10 ||
        u_dut.ctx_admit_weight_held != '0)
      fail("BUDGET not lowered in a decision cycle with no weight held");
    while (u_dut.ctx_admit_weight_held == '0 && results.size() == 0) @(negedge clk);
    if (u_dut.ctx_admit_weight[1] <= WeightW'(cfg.budget))
      fail("held weight not above the lowered budget");

    wait_program();
    expect_event(0, 2, VERDICT_ERROR, "descriptor heavier than the new budget");
    expect_event(1, 1, VERDICT_PASS, "session admitted under the old budget");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
    if (requests[2].size() != 0) fail("requests for the skipped descriptor");
  endtask

  // The configuration write of request index carries the launch bit and the
  // settle of the descriptor, and a START follows it
  task automatic expect_logic_config(input int d, input int index, input bit launch_shift,
                                     input logic [1:0] settle, input string what);
    /*verilator no_inline_task*/
    ep_cfg0_t cfg0;
    ep_ctrl_t ctrl;
    bit       started;
    expect_write(d, index, EpCfg0, 3, what);
    if (requests[d].size() <= index) return;
    cfg0 = ep_cfg0_t'(requests[d][index].payload[0]);
    if (cfg0.launch_shift != launch_shift || cfg0.settle != settle || cfg0.chain_len_m1 != 8'd31 ||
        cfg0.reseed_interval != 8'd1)
      fail($sformatf("%s: EP_CFG0 0x%08h, expected launch bit %0d and settle %0d", what,
                     requests[d][index].payload[0], launch_shift, settle));
    started = 1'b0;
    for (int r = index + 1; r < requests[d].size(); r++) begin
      ctrl = ep_ctrl_t'(requests[d][r].payload[0]);
      if (requests[d][r].cmd.addr == EpCtrl && ctrl.start && ctrl.kind == KIND_LOGIC) begin
        started = 1'b1;
        break;
      end
      if (requests[d][r].cmd.addr == EpCfg0) break;
    end
    if (!started) fail($sformatf("%s: no LOGIC START after the configuration", what));
  endtask

  function automatic int count_events(input int d, input verdict_e expected);
    int count;
    count = 0;
    foreach (events[n]) if (events[n].domain == d && events[n].verdict == expected) count++;
    return count;
  endfunction

  // Every domain has a one-cycle scan enable. LOS and a settle of 0 run on
  // every domain and carry their launch bit to EP_CFG0, and a MEMORY
  // descriptor with the launch bit is still skipped with ERROR.
  task automatic test_launch_mode();
    /*verilator no_inline_task*/
    if (ScanEnOneCycle != '1) fail("launch_mode needs every domain with a one-cycle scan enable");
    put_logic_desc(0, 0, 4'b0000, 8'd20, 1'b1, 2'd0, 1'b0);
    put_logic_desc(1, 1, 4'b0000, 8'd20, 1'b0, 2'd0, 1'b0);
    put_logic_desc(2, 2, 4'b0000, 8'd20, 1'b1, 2'd2, 1'b0);
    put_memory_desc_launch(3, 3, 1'b0);
    put_logic_desc(4, 3, 4'b0000, 8'd20, 1'b0, 2'd1, 1'b1);
    fuse_shadow_valid = 1'b1;
    start_program();
    wait_program();
    wait_cycles(20);

    expect_logic_config(0, 0, 1'b1, 2'd0, "LOS with a settle of 0");
    expect_logic_config(1, 0, 1'b0, 2'd0, "LOC with a settle of 0");
    expect_logic_config(2, 0, 1'b1, 2'd2, "LOS with a settle of 2");
    expect_logic_config(3, 0, 1'b0, 2'd1, "LOC after the skipped MEMORY descriptor");
    for (int d = 0; d < NumDomains; d++) begin
      if (count_events(d, VERDICT_PASS) != 1)
        fail($sformatf("domain %0d: %0d PASS reports", d, count_events(d, VERDICT_PASS)));
    end
    if (count_events(3, VERDICT_ERROR) != 1) fail("MEMORY descriptor with the launch bit not skipped");
    if (events.size() != 5) fail($sformatf("%0d events", events.size()));
    if (launch_skips != 1) fail($sformatf("%0d launch skip pulses, expected 1", launch_skips));
    for (int r = 0; r < requests[3].size(); r++) begin
      if (requests[3][r].cmd.addr == EpCfg2 || requests[3][r].cmd.addr == EpMemSetupBase)
        fail("MEMORY descriptor with the launch bit sent to the ring");
    end
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // Domains 0 and 2 have no one-cycle scan enable. Each descriptor that breaks
  // the launch rule is skipped with ERROR at the head, while the session
  // before it still runs, and the next descriptor runs.
  task automatic test_launch_skips();
    /*verilator no_inline_task*/
    verdict_e errors_seen[$];
    int       error_domains[$];
    int       expected_domains[$];
    int       group_report;
    int       domain2_pass;
    if (ScanEnOneCycle != 4'b1010) fail("launch_skips needs domains 1 and 3 alone one-cycle");
    cfg.budget = 10'd100;
    put_logic_desc(0, 0, 4'b0000, 8'd20, 1'b1, 2'd2, 1'b0);   // LOS on 0
    put_logic_desc(1, 0, 4'b0000, 8'd20, 1'b0, 2'd1, 1'b0);   // runs
    put_logic_desc(2, 2, 4'b0000, 8'd20, 1'b0, 2'd0, 1'b0);   // settle 0 on 2
    put_logic_desc(3, 2, 4'b0000, 8'd20, 1'b0, 2'd2, 1'b0);   // runs
    put_logic_desc(4, 0, 4'b1110, 8'd20, 1'b0, 2'd0, 1'b0);   // group, member 2 without
    put_logic_desc(5, 1, 4'b0000, 8'd20, 1'b1, 2'd0, 1'b0);   // LOS on 1 runs
    put_memory_desc_launch(6, 3, 1'b0);                       // MEMORY with the bit
    put_logic_desc(7, 0, 4'b0000, 8'd200, 1'b1, 2'd1, 1'b0);  // LOS and too heavy, once
    put_logic_desc(8, 1, 4'b0000, 8'd200, 1'b0, 2'd1, 1'b0);  // too heavy alone, no count
    put_logic_desc(9, 3, 4'b0000, 8'd20, 1'b1, 2'd0, 1'b0);   // LOS on 3 runs
    put_memory_desc(10, 3, 1, 8'd20, 8'h01, 4'h1, 1'b1);      // MEMORY runs
    fuse_shadow_valid = 1'b1;
    start_program();
    wait_program();
    wait_cycles(20);

    // skips in program order, the group once per member
    expected_domains = '{0, 2, 1, 2, 3, 3, 0, 1};
    group_report = -1;
    domain2_pass = -1;
    foreach (events[n]) begin
      if (events[n].verdict == VERDICT_ERROR) begin
        error_domains.push_back(events[n].domain);
        if (error_domains.size() == 3) group_report = n;
      end else if (events[n].verdict == VERDICT_PASS && events[n].domain == 2 && domain2_pass < 0) begin
        domain2_pass = n;
      end else if (events[n].verdict != VERDICT_PASS) begin
        fail($sformatf("event %0d domain %0d verdict %0d", n, events[n].domain, events[n].verdict));
      end
    end
    if (error_domains != expected_domains) begin
      fail($sformatf("ERROR reports on domains %p, expected %p", error_domains, expected_domains));
    end
    if (group_report < 0 || domain2_pass < 0 || group_report > domain2_pass)
      fail("group skip waited for the session of domain 2");
    expect_logic_config(0, 0, 1'b0, 2'd1, "LOC on domain 0 after the LOS skip");
    expect_logic_config(2, 0, 1'b0, 2'd2, "LOC on domain 2 after the settle 0 skip");
    expect_logic_config(1, 0, 1'b1, 2'd0, "LOS on domain 1 with a one-cycle scan enable");
    expect_logic_config(3, 0, 1'b1, 2'd0, "LOS on domain 3 with a one-cycle scan enable");
    for (int d = 0; d < NumDomains; d++) begin
      int configs;
      configs = 0;
      for (int r = 0; r < requests[d].size(); r++) begin
        if (requests[d][r].cmd.addr == EpCfg0) configs++;
      end
      if (configs != 1)
        fail($sformatf("domain %0d: %0d configuration writes, expected 1", d, configs));
    end
    if (count_events(0, VERDICT_PASS) != 1 || count_events(1, VERDICT_PASS) != 1 ||
        count_events(2, VERDICT_PASS) != 1 || count_events(3, VERDICT_PASS) != 2)
      fail("sessions that follow the skips did not all run");
    if (launch_skips != 5) fail($sformatf("%0d launch skip pulses, expected 5", launch_skips));
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // ==========================================================================
  // Chain capture sessions
  // ==========================================================================

  // Chain table entry w of descriptor n, one 64-byte entry per window
  function automatic logic [31:0] chain_entry_addr(input logic [31:0] table_addr, input int w);
    return {table_addr[31:6], 6'b0} + 32'(64 * w);
  endfunction

  function automatic logic [NumChains-1:0] chain_table_entry(input logic [31:0] table_addr,
                                                             input int w);
    logic [NumChains-1:0] entry;
    for (int k = 0; k < 8; k++) entry[64*k+:64] = mem_read(chain_entry_addr(table_addr, w) + 32'(8 * k));
    return entry;
  endfunction

  // LOGIC descriptor n on domain d with chain capture, P patterns in windows
  // of one pattern, and a chain table of P entries at table_addr
  task automatic put_chain_desc(input int n, input int d, input logic [3:0] members,
                                input int patterns, input bit chain_capture,
                                input logic [31:0] table_addr, input bit last);
    /*verilator no_inline_task*/
    desc_word0_t word0;
    logic [31:0] base;
    base = ProgramBase + 32'(64 * n);
    put_logic_desc(n, d, members, 8'd20, 1'b0, 2'd1, last);
    word0 = desc_word0_t'(mem_words[base]);
    word0.pattern_count = 16'(patterns);
    word0.chain_capture = chain_capture;
    mem_words[base] = word0;
    mem_words[base + 32'd40] = {$urandom, table_addr};
    for (int e = 0; e < patterns; e++) begin
      mem_words[SeedBase + 32'(n * 32'h100 + 16 * e)] = {$urandom, $urandom};
      mem_words[SeedBase + 32'(n * 32'h100 + 16 * e + 8)] = {$urandom, $urandom};
      mem_words[GoldenBase + 32'(n * 32'h100 + 8 * e)] = {$urandom, $urandom};
    end
    for (int w = 0; w < patterns; w++) begin
      for (int k = 0; k < 8; k++)
        mem_words[chain_entry_addr(table_addr, w) + 32'(8 * k)] = {$urandom, $urandom};
    end
  endtask

  // A window of domain d fails: its entry enters the fail FIFO, with a random
  // chain vector when chain is set, and a status word reports the count
  task automatic post_fail(input int d, input int window, input bit chain, input bit ended);
    /*verilator no_inline_task*/
    ep_fail_t     entry;
    status_word_t word;
    entry.window = window;
    entry.pattern = 16'(window);
    entry.signature = {$urandom, $urandom};
    entry.index = ep_next_index[d];
    entry.chain = chain;
    for (int w = 0; w < 16; w++) entry.vector[32*w+:32] = chain ? $urandom : 32'h0;
    ep_next_index[d] = ep_next_index[d] + 8'd1;
    ep_fifo[d].push_back(entry);
    if (!ended) begin
      word = '0;
      word.tag = ep_tag[d];
      word.state = SESS_RUN;
      word.fail_count = 4'(ep_fifo[d].size());
      status_queue[d].push_back(word);
    end
  endtask

  // The expected fail log entries of domain d, with the chain flag they
  // should carry after the table read
  typedef struct {
    ep_fail_t entry;
    bit       flag;
  } expected_fail_t;

  expected_fail_t expected_fails[NumDomains][$];

  task automatic expect_fail(input int d, input bit table_error);
    /*verilator no_inline_task*/
    expected_fail_t expected;
    expected.entry = ep_fifo[d][ep_fifo[d].size() - 1];
    expected.flag  = expected.entry.chain && !table_error;
    expected_fails[d].push_back(expected);
  endtask

  task automatic wait_requests(input int d, input int count);
    /*verilator no_inline_task*/
    int unsigned limit;
    limit = cycle + 20000;
    while (requests[d].size() < count && cycle < limit) @(posedge clk);
    if (requests[d].size() < count) fail($sformatf("domain %0d: %0d requests", d, requests[d].size()));
  endtask

  // START of a session sent and completed, at request first or later
  task automatic wait_started(input int d, input int first = 0);
    /*verilator no_inline_task*/
    int unsigned limit;
    bit          started;
    limit = cycle + 20000;
    started = 1'b0;
    while (!started && cycle < limit) begin
      @(posedge clk);
      for (int r = first; r < requests[d].size(); r++) begin
        if (requests[d][r].cmd.addr == EpCtrl && requests[d][r].done_at != 0) started = 1'b1;
      end
    end
    if (!started) fail($sformatf("domain %0d: no START completed", d));
  endtask

  task automatic wait_fifo_empty(input int d);
    /*verilator no_inline_task*/
    int unsigned limit;
    limit = cycle + 20000;
    while (ep_fifo[d].size() != 0 && cycle < limit) @(posedge clk);
    if (ep_fifo[d].size() != 0) fail($sformatf("domain %0d: fail FIFO not drained", d));
  endtask

  // The drain of domain d against the model: per entry the head READ, four
  // chain READs at EP_CHAIN0, 4, 8 and 12 for a chain entry, and the remove
  // WRITE of its index after the push. A flagged entry is pushed with the
  // table entry XOR the chain registers, only after its table burst and its
  // four chain READs have completed.
  task automatic check_drain(input int d, input logic [31:0] table_addr, input string what,
                             input int first = 0);
    /*verilator no_inline_task*/
    int          fails[$];
    int          r;
    foreach (fail_log[n]) if (int'(fail_log[n].domain) == d) fails.push_back(n);
    if (fails.size() != expected_fails[d].size()) begin
      fail($sformatf("%s: %0d fail log entries of domain %0d, expected %0d", what, fails.size(), d,
                     expected_fails[d].size()));
      return;
    end
    r = first;
    for (int e = 0; e < expected_fails[d].size(); e++) begin
      expected_fail_t  expected;
      fail_log_entry_t logged_entry;
      int              reads[4];
      int              remove_at;
      expected = expected_fails[d][e];
      logged_entry = fail_log[fails[e]];
      if (logged_entry.kind != 1'b0 || logged_entry.chain != expected.flag ||
          logged_entry.entry.window_index != 16'(expected.entry.window) ||
          logged_entry.entry.last_pattern != expected.entry.pattern ||
          logged_entry.entry.signature != expected.entry.signature)
        fail($sformatf("%s: entry %0d window %0d flag %0d, expected window %0d flag %0d", what, e,
                       logged_entry.entry.window_index, logged_entry.chain, expected.entry.window,
                       expected.flag));
      if (expected.flag && fail_chains[fails[e]] !=
          (chain_table_entry(table_addr, expected.entry.window) ^ expected.entry.vector))
        fail($sformatf("%s: entry %0d vector differs from the table XOR the chain registers", what, e));

      // requests of the entry, skipping polls and head READs that found nothing
      while (r < requests[d].size() && !(requests[d][r].cmd.addr == EpFailHead &&
                                         requests[d][r].head_valid)) begin
        if (requests[d][r].cmd.addr == EpFailRemove ||
            requests[d][r].cmd.addr[10:4] == EpChainBase[10:4])
          fail($sformatf("%s: request %0d at 0x%03h outside a drain", what, r,
                         requests[d][r].cmd.addr));
        r++;
      end
      if (r >= requests[d].size()) begin
        fail($sformatf("%s: no head READ for entry %0d", what, e));
        return;
      end
      r++;
      if (expected.entry.chain) begin
        for (int k = 0; k < 4; k++) begin
          while (r < requests[d].size() && requests[d][r].cmd.addr == EpStatus) r++;
          if (r >= requests[d].size() || requests[d][r].cmd.op != OP_READ ||
              requests[d][r].cmd.addr != EpChainBase + 11'(4 * k) ||
              requests[d][r].cmd.len != LenW'(4)) begin
            fail($sformatf("%s: entry %0d chain READ %0d missing or out of order", what, e, k));
            return;
          end
          reads[k] = r;
          r++;
        end
      end
      while (r < requests[d].size() && requests[d][r].cmd.addr == EpStatus) r++;
      if (r >= requests[d].size() || requests[d][r].cmd.op != OP_WRITE ||
          requests[d][r].cmd.addr != EpFailRemove ||
          requests[d][r].payload[0][7:0] != expected.entry.index) begin
        fail($sformatf("%s: entry %0d not removed after its reads", what, e));
        return;
      end
      remove_at = requests[d][r].at;
      r++;
      if (fail_at[fails[e]] >= remove_at)
        fail($sformatf("%s: entry %0d removed before it was pushed", what, e));
      if (expected.entry.chain) begin
        logic [31:0] entry_addr;
        entry_addr = chain_entry_addr(table_addr, expected.entry.window);
        for (int k = 0; k < 4; k++) begin
          if (requests[d][reads[k]].done_at == 0 || requests[d][reads[k]].done_at >= fail_at[fails[e]])
            fail($sformatf("%s: entry %0d pushed before chain READ %0d completed", what, e, k));
        end
        if (!burst_done_at.exists(entry_addr) || burst_done_at[entry_addr] >= fail_at[fails[e]])
          fail($sformatf("%s: entry %0d pushed before its table burst ended", what, e));
      end
    end
    while (r < requests[d].size()) begin
      if (requests[d][r].cmd.addr == EpFailRemove ||
          requests[d][r].cmd.addr[10:4] == EpChainBase[10:4])
        fail($sformatf("%s: request %0d at 0x%03h after the last entry", what, r,
                       requests[d][r].cmd.addr));
      r++;
    end
  endtask

  // Each table entry of the drained windows is read once as one 8-beat burst
  task automatic check_table_reads(input int d, input logic [31:0] table_addr, input string what);
    /*verilator no_inline_task*/
    for (int e = 0; e < expected_fails[d].size(); e++) begin
      logic [31:0] entry_addr;
      int          count;
      if (!expected_fails[d][e].entry.chain) continue;
      entry_addr = chain_entry_addr(table_addr, expected_fails[d][e].entry.window);
      count = 0;
      foreach (reads_seen[n]) begin
        if (reads_seen[n].addr == entry_addr) begin
          count++;
          if (reads_seen[n].beats != 8) fail($sformatf("%s: table read of %0d beats", what,
                                                       reads_seen[n].beats));
        end
      end
      if (count != 1) fail($sformatf("%s: table entry of window %0d read %0d times", what,
                                     expected_fails[d][e].entry.window, count));
    end
  endtask

  task automatic expect_chain_config(input int d, input bit chain_capture, input string what);
    /*verilator no_inline_task*/
    bit found;
    found = 1'b0;
    for (int r = 0; r < requests[d].size(); r++) begin
      if (requests[d][r].cmd.addr == EpCfg0 && requests[d][r].payload.size() == 3) begin
        ep_cfg0_t cfg0;
        cfg0 = ep_cfg0_t'(requests[d][r].payload[0]);
        found = 1'b1;
        if (cfg0.chain_capture != chain_capture)
          fail($sformatf("%s: EP_CFG0 0x%08h, expected chain capture %0d", what,
                         requests[d][r].payload[0], chain_capture));
      end
    end
    if (!found) fail($sformatf("%s: no EP_CFG0 write", what));
  endtask

  // Entries in several windows, drained during the run and after ENDED,
  // beside a session with chain capture off whose entry has no vector. The
  // table address carries low bits that are ignored, and the table starts one
  // entry below a 4 KB boundary.
  task automatic test_chain_drain();
    /*verilator no_inline_task*/
    logic [31:0] table_addr;
    table_addr = ChainBase + 32'h0FE5;
    ended_verdict[1] = VERDICT_FAIL;
    ended_verdict[2] = VERDICT_FAIL;
    ended_hold[1] = 1'b1;
    ended_hold[2] = 1'b1;
    put_chain_desc(0, 1, 4'b0000, 300, 1'b1, table_addr, 1'b0);
    put_chain_desc(1, 2, 4'b0000, 4, 1'b0, ChainBase + 32'h8000, 1'b1);
    start_program();
    wait_started(1);
    wait_started(2);

    post_fail(1, 0, 1'b1, 1'b0);
    expect_fail(1, 1'b0);
    wait_cycles(3);
    post_fail(1, 3, 1'b1, 1'b0);
    expect_fail(1, 1'b0);
    post_fail(2, 2, 1'b0, 1'b0);
    expect_fail(2, 1'b0);
    wait_fifo_empty(1);
    post_fail(1, 65, 1'b1, 1'b0);
    expect_fail(1, 1'b0);
    wait_fifo_empty(1);

    // two entries left at ENDED are drained before the report
    post_fail(1, 70, 1'b1, 1'b1);
    expect_fail(1, 1'b0);
    post_fail(1, 299, 1'b1, 1'b1);
    expect_fail(1, 1'b0);
    ended_hold[1] = 1'b0;
    ended_hold[2] = 1'b0;
    wait_program();
    wait_cycles(20);

    check_drain(1, table_addr, "chain session");
    check_drain(2, ChainBase + 32'h8000, "session without chain capture");
    check_table_reads(1, table_addr, "chain session");
    expect_chain_config(1, 1'b1, "chain session");
    expect_chain_config(2, 1'b0, "session without chain capture");
    foreach (reads_seen[n]) begin
      if (reads_seen[n].addr >= ChainBase + 32'h8000 && reads_seen[n].addr < ChainBase + 32'h9000)
        fail("chain table read for a session without chain capture");
    end
    if (events.size() != 2 || count_events(1, VERDICT_FAIL) != 1 || count_events(2, VERDICT_FAIL) != 1)
      fail("verdicts of the two sessions");
    if (ep_fifo[1].size() != 0 || ep_fifo[2].size() != 0) fail("entries left in a fail FIFO");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // The chain READs complete long before the table burst, or the table burst
  // long before the chain READs
  task automatic test_chain_order(input bit rdata_first);
    /*verilator no_inline_task*/
    logic [31:0] table_addr;
    logic [31:0] entry_addr;
    int unsigned first_read;
    int unsigned last_read;
    table_addr = ChainBase + 32'h0200;
    entry_addr = chain_entry_addr(table_addr, 5);
    ended_verdict[3] = VERDICT_FAIL;
    ended_hold[3] = 1'b1;
    put_chain_desc(0, 3, 4'b0000, 8, 1'b1, table_addr, 1'b1);
    start_program();
    wait_started(3);
    if (rdata_first) mem_latency = 300;
    else chain_cpl_latency = 300;
    post_fail(3, 5, 1'b1, 1'b0);
    expect_fail(3, 1'b0);
    wait_fifo_empty(3);

    first_read = '1;
    last_read = 0;
    for (int r = 0; r < requests[3].size(); r++) begin
      if (requests[3][r].cmd.addr[10:4] == EpChainBase[10:4]) begin
        if (requests[3][r].done_at > last_read) last_read = requests[3][r].done_at;
        if (requests[3][r].done_at < first_read) first_read = requests[3][r].done_at;
      end
    end
    if (!burst_done_at.exists(entry_addr)) fail("no table burst");
    else if (rdata_first && !(last_read + 100 < burst_done_at[entry_addr]))
      fail("chain READs did not complete before the table burst");
    else if (!rdata_first && !(burst_done_at[entry_addr] + 100 < first_read))
      fail("table burst did not end before the chain READs completed");

    mem_latency = 0;
    chain_cpl_latency = CplLatency;
    post_fail(3, 6, 1'b1, 1'b0);
    expect_fail(3, 1'b0);
    wait_fifo_empty(3);
    ended_hold[3] = 1'b0;
    wait_program();
    wait_cycles(20);

    check_drain(3, table_addr, rdata_first ? "chain READs first" : "table burst first");
    check_table_reads(3, table_addr, "chain order");
    expect_event(0, 3, VERDICT_FAIL, "chain session");
  endtask

  // An error response on one beat of a chain table entry, during the run or
  // after ENDED: the entry is logged without its vector and removed, the
  // drain goes on, the verdict is the endpoint's and the error is counted
  task automatic test_chain_slverr(input bit after_ended);
    /*verilator no_inline_task*/
    logic [31:0] table_addr;
    table_addr = ChainBase + 32'h0400;
    ended_verdict[0] = VERDICT_FAIL;
    ended_hold[0] = 1'b1;
    put_chain_desc(0, 0, 4'b0000, 10, 1'b1, table_addr, 1'b0);
    put_chain_desc(1, 2, 4'b0000, 3, 1'b0, ChainBase + 32'h8000, 1'b1);
    mem_error[chain_entry_addr(table_addr, 2) + 32'd40] = 1'b1;
    start_program();
    wait_started(0);
    post_fail(0, 2, 1'b1, after_ended);
    expect_fail(0, 1'b1);
    post_fail(0, 4, 1'b1, after_ended);
    expect_fail(0, 1'b0);
    if (!after_ended) begin
      wait_fifo_empty(0);
      post_fail(0, 7, 1'b1, 1'b0);
      expect_fail(0, 1'b0);
      wait_fifo_empty(0);
    end
    ended_hold[0] = 1'b0;
    wait_program();
    wait_cycles(20);

    check_drain(0, table_addr, after_ended ? "table error after ENDED" : "table error in the run");
    if (count_events(0, VERDICT_FAIL) != 1 || events.size() != 2)
      fail("verdict of the session with a chain table error");
    if (count_events(2, VERDICT_PASS) != 1) fail("session after the chain table error");
    if (axi_errors != 1) fail($sformatf("%0d read errors counted, expected 1", axi_errors));
    if (ep_fifo[0].size() != 0) fail("entries left in the fail FIFO");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // A program abort while a chain table read is outstanding, during the run
  // or after ENDED. Nothing of the entry is pushed or removed, and a chain
  // session that follows on the domain gets its own vectors.
  task automatic test_chain_abort(input bit after_ended);
    /*verilator no_inline_task*/
    logic [31:0] table_addr;
    logic [31:0] stale_addr;
    int          config_at;
    table_addr = ChainBase + 32'h0800;
    stale_addr = chain_entry_addr(table_addr, 3);
    ended_verdict[2] = VERDICT_FAIL;
    ended_hold[2] = 1'b1;
    put_chain_desc(0, 2, 4'b0000, 6, 1'b1, table_addr, 1'b1);
    start_program();
    wait_started(2);
    mem_latency = 400;
    post_fail(2, 3, 1'b1, after_ended);
    if (after_ended) ended_hold[2] = 1'b0;
    begin
      int unsigned limit;
      int          done;
      limit = cycle + 2000;
      done = 0;
      while (done < 4 && cycle < limit) begin
        @(posedge clk);
        done = 0;
        for (int r = 0; r < requests[2].size(); r++)
        if (requests[2][r].cmd.addr[10:4] == EpChainBase[10:4] && requests[2][r].done_at != 0) done++;
      end
      if (done != 4) fail("chain READs not completed before the abort");
    end
    if (burst_done_at.exists(stale_addr)) fail("table burst ended before the abort");
    @(negedge clk);
    sw_abort_p = 1'b1;
    @(negedge clk);
    sw_abort_p = 1'b0;
    wait_program();
    mem_latency = 0;
    wait_cycles(20);

    if (fail_log.size() != 0) fail($sformatf("%0d fail log entries after the abort", fail_log.size()));
    for (int r = 0; r < requests[2].size(); r++) begin
      if (requests[2][r].cmd.addr == EpFailRemove) fail("entry removed after the abort");
    end
    if (ep_fifo[2].size() != 1) fail("entry gone from the fail FIFO after the abort");
    expect_event(0, 2, after_ended ? VERDICT_FAIL : VERDICT_ABORT, "session aborted in its drain");
    if (results.size() != 1 || results[0] != PROG_ABORTED) fail("program result after the abort");

    // the next chain session on the domain starts after the stale burst
    ended_hold[2] = 1'b1;
    put_chain_desc(1, 2, 4'b0000, 6, 1'b1, table_addr + 32'h0400, 1'b1);
    cfg.program_base[TRIG_SW] = ProgramBase + 32'd64;
    config_at = requests[2].size();
    start_program();
    wait_started(2, config_at);
    if (!burst_done_at.exists(stale_addr) ||
        burst_done_at[stale_addr] >= requests[2][config_at].at)
      fail("next session admitted before the stale table burst ended");
    post_fail(2, 3, 1'b1, 1'b0);
    expect_fail(2, 1'b0);
    wait_fifo_empty(2);
    ended_hold[2] = 1'b0;
    while (results.size() < 2) @(posedge clk);
    wait_cycles(20);
    check_drain(2, table_addr + 32'h0400, "chain session after the abort", config_at);
    expect_event(1, 2, VERDICT_FAIL, "chain session after the abort");
  endtask

  // A program abort swept over the drain of one chain entry, during the run
  // or after ENDED, one cycle later in each run. An entry is pushed only whole
  // and no later than the cycle after the abort was taken, and the sweep sees
  // both outcomes.
  task automatic test_chain_abort_sweep(input bit after_ended);
    /*verilator no_inline_task*/
    localparam int Runs = 48;
    logic [31:0] table_addr;
    int          pushed;
    table_addr = ChainBase + 32'h0C00;
    ended_verdict[1] = VERDICT_FAIL;
    put_chain_desc(0, 1, 4'b0000, 4, 1'b1, table_addr, 1'b1);
    pushed = 0;
    for (int offset = 0; offset < Runs; offset++) begin
      int          first;
      int          logged;
      int unsigned abort_at;
      bit          ended_before;
      ep_fail_t    entry;
      first = requests[1].size();
      logged = fail_log.size();
      ended_hold[1] = 1'b1;
      start_program();
      wait_started(1, first);
      post_fail(1, 2, 1'b1, after_ended);
      entry = ep_fifo[1][0];
      if (after_ended) ended_hold[1] = 1'b0;
      while (requests[1][requests[1].size() - 1].cmd.addr != EpFailHead) @(posedge clk);
      wait_cycles(offset);
      @(negedge clk);
      abort_at = cycle;
      ended_before = !u_dut.u_prog.program_running;
      sw_abort_p = 1'b1;
      @(negedge clk);
      sw_abort_p = 1'b0;
      while (results.size() < offset + 1) @(posedge clk);
      wait_cycles(5);

      // a program no longer running when the abort is taken has drained its entry
      if (results[offset] != (ended_before ? PROG_FAIL : PROG_ABORTED) ||
          events[offset].domain != 1 ||
          events[offset].verdict != (after_ended ? VERDICT_FAIL : VERDICT_ABORT) ||
          (ended_before && fail_log.size() != logged + 1))
        fail($sformatf("run %0d: result %0d verdict %0d", offset, results[offset],
                       events[offset].verdict));
      if (fail_log.size() > logged + 1) fail($sformatf("run %0d: entry pushed twice", offset));
      if (fail_log.size() == logged + 1) begin
        pushed++;
        if (!fail_log[logged].chain ||
            fail_chains[logged] != (chain_table_entry(table_addr, 2) ^ entry.vector))
          fail($sformatf("run %0d: entry pushed without its whole vector", offset));
        if (fail_at[logged] > abort_at + 1)
          fail($sformatf("run %0d: entry pushed %0d cycles after the abort", offset,
                         fail_at[logged] - abort_at));
      end
    end
    if (pushed == 0 || pushed == Runs)
      fail($sformatf("%0d of %0d runs pushed the entry, the sweep missed the push", pushed, Runs));
  endtask

  // A chain READ ends with a link error. During the run the session ends with
  // ERROR, after ENDED it keeps its verdict, and the entry is neither pushed
  // nor removed.
  task automatic test_chain_read_error(input bit after_ended);
    /*verilator no_inline_task*/
    logic [31:0] table_addr;
    table_addr = ChainBase + 32'h0A00;
    ended_verdict[3] = VERDICT_FAIL;
    ended_hold[3] = 1'b1;
    put_chain_desc(0, 3, 4'b0000, 4, 1'b1, table_addr, 1'b1);
    start_program();
    wait_started(3);
    chain_link_error[3] = 1'b1;
    post_fail(3, 1, 1'b1, after_ended);
    if (after_ended) ended_hold[3] = 1'b0;
    wait_program();
    wait_cycles(20);
    chain_link_error[3] = 1'b0;
    if (fail_log.size() != 0) fail($sformatf("%0d fail log entries", fail_log.size()));
    for (int r = 0; r < requests[3].size(); r++) begin
      if (requests[3][r].cmd.addr == EpFailRemove) fail("entry removed after a chain READ error");
    end
    if (ep_fifo[3].size() != 1) fail("entry gone from the fail FIFO");
    expect_event(0, 3, after_ended ? VERDICT_FAIL : VERDICT_ERROR, "session with a chain READ error");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // A MEMORY descriptor with the chain capture bit (byte 5 bit 7) is skipped
  // with ERROR like one with the launch bit, and the next descriptor runs
  task automatic test_chain_memory_skip();
    /*verilator no_inline_task*/
    desc_word0_t word0;
    put_memory_desc(0, 3, 1, 8'd20, 8'h01, 4'h1, 1'b0);
    word0 = desc_word0_t'(mem_words[ProgramBase]);
    word0.chain_capture = 1'b1;
    mem_words[ProgramBase] = word0;
    put_chain_desc(1, 3, 4'b0000, 2, 1'b1, ChainBase, 1'b1);
    fuse_shadow_valid = 1'b1;
    start_program();
    wait_program();
    wait_cycles(20);
    expect_event(0, 3, VERDICT_ERROR, "MEMORY descriptor with the chain capture bit");
    expect_event(1, 3, VERDICT_PASS, "LOGIC descriptor after the skip");
    if (events.size() != 2) fail($sformatf("%0d events", events.size()));
    if (launch_skips != 1) fail($sformatf("%0d launch skip pulses, expected 1", launch_skips));
    for (int r = 0; r < requests[3].size(); r++) begin
      if (requests[3][r].cmd.addr == EpCfg2 || requests[3][r].cmd.addr == EpMemSetupBase)
        fail("MEMORY descriptor with the chain capture bit sent to the ring");
    end
    if (mem_reads.exists(SetupBase)) fail("setup block of the skipped descriptor read");
    expect_chain_config(3, 1'b1, "LOGIC descriptor after the skip");
    if (results.size() != 1 || results[0] != PROG_FAIL) fail("program result");
  endtask

  // ==========================================================================
  // Abort while no program runs
  // ==========================================================================

  task automatic expect_abort_lines(input logic [NumDomains-1:0] expected, input string what);
    /*verilator no_inline_task*/
    if (sched_ep_abort != expected)
      fail($sformatf("%s: abort lines 0x%0h, expected 0x%0h", what, sched_ep_abort, expected));
  endtask

  // Endpoints busy with sessions that the scheduler did not start are aborted
  // by abort_req and by the software abort while no program runs, each until
  // it is idle. A repair session outside a program is left alone, nothing is
  // reported, and a program started afterwards runs.
  task automatic test_abort_idle();
    /*verilator no_inline_task*/
    int unsigned raised_at;
    fuse_shadow_valid = 1'b1;
    wait_cycles(50);

    // abort_req while domain 2 is busy, and domain 1 busy while it is still high
    @(negedge clk);
    ep_busy[2] = 1'b1;
    wait_cycles(30);
    expect_abort_lines('0, "busy endpoint before the abort");
    @(negedge clk);
    abort_req = 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_abort_lines(4'b0100, "abort_req with domain 2 busy");
    ep_busy[1] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    @(negedge clk);
    expect_abort_lines(4'b0110, "domain 1 busy under abort_req");
    abort_req = 1'b0;
    raised_at = cycle;
    while ((ep_busy[1] || ep_busy[2]) && cycle < raised_at + 200) begin
      @(negedge clk);
      if (sched_ep_abort[0] || sched_ep_abort[3]) fail("abort line of an idle endpoint");
      if (ep_busy[2] && !sched_ep_abort[2]) fail("abort line of domain 2 fell while it was busy");
      if (ep_busy[1] && !sched_ep_abort[1]) fail("abort line of domain 1 fell while it was busy");
    end
    if (ep_busy != '0) fail("busy endpoints not released by their abort lines");
    @(negedge clk);
    @(negedge clk);
    expect_abort_lines('0, "endpoints idle after the abort");

    // the software abort, with a repair running on domain 0 outside a program
    ended_hold[0] = 1'b1;
    request_repair(4'b0001);
    wait_requests(0, 4);
    @(negedge clk);
    ep_busy[0] = 1'b1;
    ep_busy[3] = 1'b1;
    wait_cycles(5);
    @(negedge clk);
    sw_abort_p = 1'b1;
    @(negedge clk);
    sw_abort_p = 1'b0;
    @(negedge clk);
    expect_abort_lines(4'b1000, "software abort with a repair running");
    while (ep_busy[3]) begin
      @(negedge clk);
      if (sched_ep_abort[0]) fail("abort line of the repair session");
    end
    @(negedge clk);
    @(negedge clk);
    expect_abort_lines('0, "after the software abort");
    wait_cycles(20);
    ended_hold[0] = 1'b0;
    wait_cycles(EndedDelay + 20);
    ep_busy[0] = 1'b0;
    if (repairs.size() != 1 || repairs[0].domain != 0 || repairs[0].verdict != VERDICT_PASS)
      fail("repair session outside the program");
    if (events.size() != 1) fail($sformatf("%0d events, expected the repair only", events.size()));

    // a program afterwards runs
    put_chain_desc(0, 2, 4'b0000, 2, 1'b0, ChainBase, 1'b1);
    start_program();
    wait_program();
    wait_cycles(20);
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program after the aborts");
    expect_event(1, 2, VERDICT_PASS, "session after the aborts");
  endtask

  // ==========================================================================
  // Status poll spacing
  // ==========================================================================

  localparam int PollDomain = 2;
  localparam int PollTimeout = 12;

  int unsigned polls_seen[NumDomains];
  int unsigned early_words[NumDomains];
  int unsigned early_polls[NumDomains];

  // A READ of EP_STATUS may leave only once STATUS_TIMEOUT cycles have passed
  // without a status word carrying the tag of the last START on the domain.
  // Words and polls before the START completion are counted separately.
  task automatic watch_polls(input int d);
    /*verilator no_inline_task*/
    bit              first_beat;
    bit              ctrl_next;
    bit              started;
    bit              word_seen;
    int unsigned     word_at;
    int unsigned     sent;
    int unsigned     completed;
    int unsigned     start_request;
    logic [TagW-1:0] tag;
    ep_ctrl_t        ctrl;
    first_beat = 1'b1;
    ctrl_next = 1'b0;
    started = 1'b0;
    word_seen = 1'b0;
    word_at = 0;
    sent = 0;
    completed = 0;
    start_request = 0;
    tag = '0;
    forever begin
      @(posedge clk);
      if (host_chan_cpl_valid[d]) completed++;
      if (chan_host_req_valid[d]) begin
        ctrl = ep_ctrl_t'(chan_host_req_data[d]);
        if (ctrl_next && ctrl.start) begin
          tag = ctrl.tag;
          started = 1'b1;
          word_seen = 1'b0;
          start_request = sent - 1;
        end
        ctrl_next = 1'b0;
        if (first_beat) begin
          chan_cmd_t cmd;
          cmd = chan_cmd_t'(chan_host_req_data[d]);
          sent++;
          ctrl_next = (cmd.op == OP_WRITE) && (cmd.addr == EpCtrl);
          if (cmd.op == OP_READ && cmd.addr == EpStatus) begin
            polls_seen[d]++;
            if (started && completed <= start_request) early_polls[d]++;
            if (word_seen && cycle - word_at <= int'(cfg.status_timeout))
              fail($sformatf("domain %0d: status poll %0d cycles after a tagged word", d,
                             cycle - word_at));
          end
        end
        first_beat = chan_host_req_last[d];
      end
      if (started && host_sched_status_valid[d] && host_sched_status[d].tag == tag) begin
        word_seen = 1'b1;
        word_at = cycle;
        if (completed <= start_request) early_words[d]++;
      end
    end
  endtask

  // Two LOGIC sessions on domain 2 with a short STATUS_TIMEOUT and a START
  // completion that comes later than it. Tagged words arrive between START
  // and its completion, and no poll may follow one of them within the
  // timeout. The ENDED word is held until polls have run after the
  // completion.
  task automatic test_status_before_start_cpl();
    /*verilator no_inline_task*/
    cfg.status_timeout = 16'(PollTimeout);
    start_cpl_latency = 3 * PollTimeout;
    ended_hold[PollDomain] = 1'b1;
    fuse_shadow_valid = 1'b1;
    put_logic_desc(0, PollDomain, 4'b0000, 8'd20, 1'b0, 2'd1, 1'b0);
    put_logic_desc(1, PollDomain, 4'b0000, 8'd20, 1'b0, 2'd1, 1'b1);
    fork
      watch_polls(PollDomain);
    join_none
    start_program();

    for (int session = 0; session < 2; session++) begin
      int          start_request;
      int unsigned limit;
      status_word_t word;
      start_request = -1;
      limit = cycle + 20000;
      while (start_request < 0 && cycle < limit) begin
        int starts;
        @(posedge clk);
        starts = 0;
        for (int r = 0; r < requests[PollDomain].size(); r++) begin
          ep_ctrl_t ctrl;
          if (requests[PollDomain][r].cmd.addr == EpCtrl) begin
            ctrl = ep_ctrl_t'(requests[PollDomain][r].payload[0]);
            if (ctrl.start && starts == session) start_request = r;
            if (ctrl.start) starts++;
          end
        end
      end
      if (start_request < 0) begin
        fail($sformatf("session %0d: no START", session));
        break;
      end

      // the endpoint reports isolation and the run before the completion
      word = '0;
      word.tag = ep_tag[PollDomain];
      word.state = SESS_ISOLATE;
      wait_cycles(PollTimeout / 2);
      status_queue[PollDomain].push_back(word);
      word.state = SESS_RUN;
      wait_cycles(PollTimeout / 2 - 2);
      status_queue[PollDomain].push_back(word);
      wait_started(PollDomain, start_request);
      wait_cycles(3 * PollTimeout);
      status_queue[PollDomain].push_back(word);
      wait_cycles(3 * PollTimeout);
      ended_hold[PollDomain] = 1'b0;
      while (ended_armed[PollDomain]) @(posedge clk);
      ended_hold[PollDomain] = 1'b1;
    end
    wait_program();
    wait_cycles(20);

    if (early_words[PollDomain] < 4)
      fail($sformatf("%0d tagged words before the START completions", early_words[PollDomain]));
    if (early_polls[PollDomain] < 2)
      fail($sformatf("%0d polls before the START completions", early_polls[PollDomain]));
    if (polls_seen[PollDomain] < 6) fail($sformatf("%0d status polls", polls_seen[PollDomain]));
    if (count_events(PollDomain, VERDICT_PASS) != 2 || events.size() != 2)
      fail("verdicts of the two sessions");
    if (results.size() != 1 || results[0] != PROG_PASS) fail("program result");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string test_name;
  int    power_offset;

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b1;
    key_on = 1'b0;
    abort_req = 1'b0;
    sw_start_p = 1'b0;
    repair_req_p = '0;
    dom_pwr_on = '1;
    dom_repair_done = '0;
    fuse_shadow_valid = 1'b0;
    launch_skips = 0;
    ep_busy = '0;
    chain_cpl_latency = CplLatency;
    start_cpl_latency = CplLatency;
    for (int d = 0; d < NumDomains; d++) begin
      polls_seen[d] = 0;
      early_words[d] = 0;
      early_polls[d] = 0;
      ep_next_index[d] = '0;
      chain_link_error[d] = 1'b0;
      ep_tag[d] = '0;
      abort_seen[d] = 0;
      ended_verdict[d] = VERDICT_PASS;
      ended_flags[d] = '0;
      ended_hold[d] = 1'b0;
      last_status[d] = '0;
      flag_clears[d] = 0;
      put_entry(d, 17 + 100 * d, 1'b0);
    end
    cfg = '0;
    cfg.trigger_enable = 4'b0001;
    cfg.program_base[TRIG_SW] = ProgramBase;
    cfg.budget = 10'd100;
    cfg.handshake_timeout = 16'h0123;
    cfg.status_timeout = 16'h1000;
    cfg.repair_base = RepairBase;
    cfg.repair_weight = 8'd16;
    if (!$value$plusargs("test=%s", test_name)) test_name = "repair_boot";
    if (!$value$plusargs("power_offset=%d", power_offset)) power_offset = 0;

    case (test_name)
      "repair_boot": begin
        cfg.repair_auto_enable = 4'b0011;
        put_entry(1, 40, 1'b1);
      end
      "memory_program": cfg.repair_auto_enable = 4'b0001;
      "memory_after_repair": cfg.repair_auto_enable = 4'b0001;
      "power_return": begin
        cfg.repair_auto_enable = 4'b1000;
        dom_repair_done = 4'b1111;
      end
      "power_settle": begin
        cfg.repair_auto_enable = 4'b1110;
        dom_repair_done = 4'b1111;
        dom_pwr_on = 4'b0001;
      end
      default: ;
    endcase

    apply_reset();

    case (test_name)
      "repair_boot":         test_repair_boot();
      "memory_program":      begin
        // the automatic repair of domain 0 is refused by a bad entry first
        put_entry(0, 0, 1'b0);
        wait_cycles(10);
        fuse_shadow_valid = 1'b1;
        wait_cycles(1000);
        events.delete();
        test_memory_program();
      end
      "memory_after_repair": test_memory_after_repair();
      "repair_again":        test_repair_again();
      "power_return":        test_power_return();
      "repair_abort":        test_repair_abort();
      "entry_errors":        test_entry_errors();
      "flags_power":         test_flags_power(power_offset);
      "program_beside_repair": test_program_beside_repair();
      "power_settle":        test_power_settle();
      "budget_drop_idle":    test_budget_drop_idle();
      "launch_mode":         test_launch_mode();
      "launch_skips":        test_launch_skips();
      "chain_drain":         test_chain_drain();
      "chain_rdata_first":   test_chain_order(1'b1);
      "chain_table_first":   test_chain_order(1'b0);
      "chain_slverr_run":    test_chain_slverr(1'b0);
      "chain_slverr_ended":  test_chain_slverr(1'b1);
      "chain_abort_run":     test_chain_abort(1'b0);
      "chain_abort_ended":   test_chain_abort(1'b1);
      "chain_memory_skip":   test_chain_memory_skip();
      "chain_abort_sweep":   test_chain_abort_sweep(1'b0);
      "chain_abort_sweep_ended": test_chain_abort_sweep(1'b1);
      "chain_read_error_run": test_chain_read_error(1'b0);
      "chain_read_error_ended": test_chain_read_error(1'b1);
      "abort_idle":          test_abort_idle();
      "status_before_start_cpl": test_status_before_start_cpl();
      default:               fail($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
