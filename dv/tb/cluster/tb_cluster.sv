// ============================================================================
// tb_cluster.sv
// Ring host and one domain cluster against the model
// ============================================================================

module tb_cluster
  import jlb_pkg::*;
#(
    // Scan enable of the domain settles in one clk period
    parameter logic ScanEnOneCycle = 1'b1
);

  localparam int unsigned CaseWords = 65536;
  localparam int unsigned CaseMagic = 32'h4A4C_4243;
  localparam int unsigned SessionMagic = 32'h5345_5353;
  localparam int unsigned StatusPoll = 3000;
  localparam int unsigned MaxErrorsShown = 20;

  localparam int unsigned FlagWindowReset = 0;
  localparam int unsigned FlagExactTiming = 1;
  localparam int unsigned FlagXprone = 2;
  localparam int unsigned FlagStuck = 3;
  localparam int unsigned FlagStuckValue = 4;
  localparam int unsigned FlagLateSeed = 5;
  localparam int unsigned FlagCaptureOnly = 6;
  localparam int unsigned FlagLateGolden = 7;
  localparam int unsigned FlagKeepFails = 8;
  localparam int unsigned FlagDrainLive = 9;
  localparam int unsigned FlagAbort = 10;
  localparam int unsigned FlagAbortAfterAck = 11;
  localparam int unsigned FlagCodes = 12;
  localparam int unsigned FlagLaunchShift = 13;
  localparam int unsigned FlagAbortPart = 14;
  localparam int unsigned FlagModeChange = 15;
  localparam int unsigned FlagScanEnRefused = 16;
  localparam int unsigned FlagChain = 17;
  localparam int unsigned FlagChainHold = 18;
  localparam int unsigned FlagScanErrors = 19;
  localparam int unsigned FlagChainZero = 20;
  localparam int unsigned FlagIsoHold = 21;
  localparam int unsigned FlagScanInHold = 22;
  localparam int unsigned AbortLatency = 8;

  // The abort line is registered once in the endpoint, and the sequencer
  // abort follows in the next cycle
  localparam int unsigned AbortToSequencer = 2;

  // ==========================================================================
  // Clock, reset and DUT wiring
  // ==========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic                                 por_n;
  int unsigned                          cycle;

  host_cfg_t                            host_cfg;
  logic         [ NumDomains-1:0]       host_pwr_on;
  logic         [NumChannels-1:0]       chan_req_valid;
  logic         [NumChannels-1:0]       chan_req_last;
  logic         [NumChannels-1:0][31:0] chan_req_data;
  logic         [NumChannels-1:0]       host_req_ready;
  logic         [NumChannels-1:0]       host_cpl_valid;
  chan_cpl_t    [NumChannels-1:0]       host_cpl;
  logic         [ NumDomains-1:0]       host_status_valid;
  status_word_t [ NumDomains-1:0]       host_status;
  logic         [ NumDomains-1:0]       host_idle;
  logic         [ NumDomains-1:0]       host_link_error;
  logic                                 host_undeliverable;
  ring_flit_t                           host_domain_flit;
  ring_flit_t                           domain_host_flit;
  ring_flit_t                           ring_domain_flit;
  logic                                 group_mode;
  ring_flit_t                           ring_host_flit;

  logic                                 sched_abort;
  logic                                 dom_pwr_on_sync;
  logic                                 ep_idle;
  logic         [  NumChains-1:0]       dom_scan_in;
  logic         [  NumChains-1:0]       dom_scan_out;
  logic         [  NumChains-1:0]       plant_scan_out;
  logic         [  NumChains-1:0]       scan_out_error;
  logic                                 dom_scan_en;
  logic                                 dom_clk_en;
  logic                                 dom_iso_req;
  logic                                 dom_rst_req;
  logic                                 dom_iso_ack;
  logic                                 responder_iso_ack;
  logic                                 iso_ack_hold;
  logic                                 dom_rst_ack;

  int unsigned                          plant_chain_len;
  logic                                 plant_stuck_en;
  int unsigned                          plant_stuck_chain;
  int unsigned                          plant_stuck_flop;
  logic                                 plant_stuck_value;
  logic                                 plant_stuck_capture_only;
  logic                                 plant_xprone_en;
  logic         [  NumChains-1:0]       plant_xprone_chains;

  logic                                 dom_mem_test_en;
  logic         [    MemIdxW-1:0]       dom_mem_sel;
  logic         [   MemAddrW-1:0]       dom_mem_addr;
  logic                                 dom_mem_we;
  logic                                 dom_mem_re;
  logic         [   MemDataW-1:0]       dom_mem_wdata;
  logic         [   MemDataW-1:0]       dom_mem_rdata;
  logic                                 dom_rep_shift;
  logic                                 dom_rep_update;
  logic                                 dom_rep_si;
  logic                                 dom_rep_so;
  logic                                 dom_repair_done;

  int unsigned                          mem_read_latency   [NumMemories];
  logic                                 mem_stuck_en;
  int unsigned                          mem_stuck_memory;
  int unsigned                          mem_stuck_address;
  int unsigned                          mem_stuck_bit;
  logic                                 mem_stuck_value;
  int unsigned                          chain_len;
  logic                                 chain_break_en;
  int unsigned                          chain_break_stage;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assign host_pwr_on = {{(NumDomains - 1) {1'b0}}, dom_pwr_on_sync};

  jlb_snet_host u_host (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_host_cfg            (host_cfg),
      .host_regs_inject_done_p  (),
      .host_regs_undeliverable_p(host_undeliverable),
      .host_regs_link_error_p   (host_link_error),
      .host_regs_power_fail_p   (),
      .dom_pwr_on               (host_pwr_on),
      .chan_host_req_valid      (chan_req_valid),
      .chan_host_req_last       (chan_req_last),
      .chan_host_req_data       (chan_req_data),
      .host_chan_req_ready      (host_req_ready),
      .host_chan_cpl_valid      (host_cpl_valid),
      .host_chan_cpl            (host_cpl),
      .host_sched_status_valid  (host_status_valid),
      .host_sched_status        (host_status),
      .host_sched_idle          (host_idle),
      .host_ring_flit           (host_domain_flit),
      .ring_host_flit           (ring_host_flit)
  );

  jlb_domain #(
      .DomainId      (4'd0),
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_domain (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_n           (por_n),
      .dom_pwr_on_async(1'b1),
      .ring_in_flit    (ring_domain_flit),
      .ring_out_flit   (domain_host_flit),
      .sched_ep_abort  (sched_abort),
      .ep_sched_idle   (ep_idle),
      .dom_pwr_on_sync (dom_pwr_on_sync),
      .dom_scan_in     (dom_scan_in),
      .dom_scan_out    (dom_scan_out),
      .dom_scan_en     (dom_scan_en),
      .dom_clk_en      (dom_clk_en),
      .dom_iso_req     (dom_iso_req),
      .dom_rst_req     (dom_rst_req),
      .dom_iso_ack     (dom_iso_ack),
      .dom_rst_ack     (dom_rst_ack),
      .dom_mem_test_en (dom_mem_test_en),
      .dom_mem_sel     (dom_mem_sel),
      .dom_mem_addr    (dom_mem_addr),
      .dom_mem_we      (dom_mem_we),
      .dom_mem_re      (dom_mem_re),
      .dom_mem_wdata   (dom_mem_wdata),
      .dom_mem_rdata   (dom_mem_rdata),
      .dom_rep_shift   (dom_rep_shift),
      .dom_rep_update  (dom_rep_update),
      .dom_rep_si      (dom_rep_si),
      .dom_rep_so      (dom_rep_so),
      .dom_repair_done (dom_repair_done)
  );

  tb_cluster_memory u_memory (
      .clk            (clk),
      .dom_mem_test_en(dom_mem_test_en),
      .dom_mem_sel    (dom_mem_sel),
      .dom_mem_addr   (dom_mem_addr),
      .dom_mem_we     (dom_mem_we),
      .dom_mem_re     (dom_mem_re),
      .dom_mem_wdata  (dom_mem_wdata),
      .dom_mem_rdata  (dom_mem_rdata),
      .read_latency   (mem_read_latency),
      .stuck_en       (mem_stuck_en),
      .stuck_memory   (mem_stuck_memory),
      .stuck_address  (mem_stuck_address),
      .stuck_bit      (mem_stuck_bit),
      .stuck_value    (mem_stuck_value)
  );

  tb_cluster_chain u_chain (
      .clk           (clk),
      .dom_rep_shift (dom_rep_shift),
      .dom_rep_si    (dom_rep_si),
      .dom_rep_update(dom_rep_update),
      .dom_rep_so    (dom_rep_so),
      .chain_len     (chain_len),
      .break_en      (chain_break_en),
      .break_stage   (chain_break_stage)
  );

  tb_cluster_plant u_plant (
      .clk               (clk),
      .dom_scan_in       (dom_scan_in),
      .dom_scan_out      (plant_scan_out),
      .dom_scan_en       (dom_scan_en),
      .dom_clk_en        (dom_clk_en),
      .chain_len         (plant_chain_len),
      .stuck_en          (plant_stuck_en),
      .stuck_chain       (plant_stuck_chain),
      .stuck_flop        (plant_stuck_flop),
      .stuck_value       (plant_stuck_value),
      .stuck_capture_only(plant_stuck_capture_only),
      .xprone_en         (plant_xprone_en),
      .xprone_chains     (plant_xprone_chains)
  );

  assign dom_scan_out = plant_scan_out ^ scan_out_error;
  assign dom_iso_ack  = responder_iso_ack && !iso_ack_hold;

  tb_cluster_responder u_responder (
      .clk        (clk),
      .dom_iso_req(dom_iso_req),
      .dom_rst_req(dom_rst_req),
      .dom_iso_ack(responder_iso_ack),
      .dom_rst_ack(dom_rst_ack)
  );

  // ==========================================================================
  // Error bookkeeping
  // ==========================================================================

  int unsigned errors;
  string       first_error;
  string       case_name;
  int unsigned session_index;

  task automatic report(input string message);
    /*verilator no_inline_task*/
    errors++;
    if (first_error == "") first_error = $sformatf("session %0d: %s", session_index, message);
    if (errors <= MaxErrorsShown)
      $display("ERROR [%0d] session %0d: %s", cycle, session_index, message);
  endtask

  task automatic abandon(input string message);
    /*verilator no_inline_task*/
    report(message);
    $display("TEST FAILED: %s", first_error);
    $fatal(1, "%s", message);
  endtask

  initial begin
    errors = 0;
    first_error = "";
    session_index = 0;
  end

  // ==========================================================================
  // Request channel and completions
  // ==========================================================================

  int unsigned req_issued;
  int unsigned cpl_received;
  chan_cpl_t   cpl_log      [int unsigned];
  pkt_op_e     req_op_log   [int unsigned];
  resp_code_e  req_code_log [int unsigned];

  initial begin
    req_issued = 0;
    cpl_received = 0;
    chan_req_valid = '0;
    chan_req_last = '0;
    chan_req_data = '0;
  end

  // Inputs change at the falling edge and outputs are read there too, so a
  // handshake seen at negedge + 1 is the one taken at the next rising edge.
  task automatic send_request(input pkt_op_e op, input logic [RegAddrW-1:0] addr,
                              input int unsigned len, input logic [31:0] payload[$],
                              input resp_code_e expect_code, output int unsigned index);
    /*verilator no_inline_task*/
    chan_cmd_t cmd;
    logic [31:0] beats[$];
    int unsigned wait_start;
    cmd = '0;
    cmd.dst = 4'd0;
    cmd.op = op;
    cmd.len = LenW'(len);
    cmd.addr = addr;
    beats.push_back(cmd);
    if (op == OP_WRITE) foreach (payload[n]) beats.push_back(payload[n]);
    index = req_issued;
    req_op_log[index] = op;
    req_code_log[index] = expect_code;
    req_issued++;
    wait_start = cycle;
    foreach (beats[n]) begin
      @(negedge clk);
      chan_req_valid[0] = 1'b1;
      chan_req_data[0]  = beats[n];
      chan_req_last[0]  = n == beats.size() - 1;
      #1;
      while (!host_req_ready[0]) begin
        @(negedge clk);
        #1;
        if (cycle - wait_start > 20000) abandon("request channel not ready");
      end
    end
    @(negedge clk);
    chan_req_valid[0] = 1'b0;
    chan_req_last[0]  = 1'b0;
    chan_req_data[0]  = '0;
  endtask

  task automatic write_words(input logic [RegAddrW-1:0] addr, input logic [31:0] words[$]);
    /*verilator no_inline_task*/
    int unsigned index;
    send_request(OP_WRITE, addr, words.size(), words, RESP_OK, index);
  endtask

  // Setup, pushes and START of a session, on the group stream in group mode
  task automatic session_write(input logic [RegAddrW-1:0] addr, input logic [31:0] words[$]);
    /*verilator no_inline_task*/
    if (group_mode) group_write(addr, words);
    else write_words(addr, words);
  endtask

  task automatic wait_completion(input int unsigned index, output chan_cpl_t cpl);
    /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while (cpl_received <= index) begin
      @(negedge clk);
      if (cycle - start > 20000) abandon($sformatf("no completion for request %0d", index));
    end
    cpl = cpl_log[index];
  endtask

  task automatic read_words(input logic [RegAddrW-1:0] addr, input int unsigned len,
                            output logic [MaxReadLen-1:0][31:0] data);
    /*verilator no_inline_task*/
    int unsigned index;
    chan_cpl_t cpl;
    logic [31:0] none[$];
    send_request(OP_READ, addr, len, none, RESP_OK, index);
    wait_completion(index, cpl);
    data = cpl.rdata;
  endtask

  always @(negedge clk) begin
    if (host_cpl_valid[0]) begin
      if (!req_op_log.exists(cpl_received)) begin
        report("completion without a request");
      end else begin
        if (host_cpl[0].link_error) report($sformatf("link error on request %0d", cpl_received));
        else if (host_cpl[0].code != req_code_log[cpl_received])
          report($sformatf(
                 "request %0d (%s): code %0h, expected %0h",
                 cpl_received,
                 req_op_log[cpl_received].name(),
                 host_cpl[0].code,
                 req_code_log[cpl_received]
                 ));
      end
      cpl_log[cpl_received] = host_cpl[0];
      cpl_received++;
    end
    if (host_cpl_valid[NumChannels-1:1] != '0) report("completion on an idle channel");
    if (host_undeliverable) report("undeliverable packet");
    if (host_link_error != '0) report("link error");
  end

  // ==========================================================================
  // Group stream
  // ==========================================================================

  // In group mode the setup, pushes, START and GO of a session reach the
  // domain as group packets. A stand-in for the host's group channel inserts
  // them in front of the domain between the host's packets and consumes them
  // when they come back, because node 0 is never the highest member.
  localparam int unsigned GroupWindow = 4;
  localparam int unsigned GroupTimeout = 600;

  typedef struct {
    pkt_op_e                          op;
    int unsigned                      seq;
    logic [RegAddrW-1:0]              addr;
    int unsigned                      len;
    logic [MaxPayload-1:0][RingW-1:0] data;
  } group_entry_t;

  logic                  group_release;
  logic [   NodeW-1:0]   group_mask;
  int unsigned           group_corrupt_pct;
  group_entry_t          group_pending[$];
  group_entry_t          group_window [$];
  int unsigned           group_send_from;
  int unsigned           group_next_seq;
  int unsigned           group_sync_seq;
  logic                  group_need_sync;
  logic                  group_counted;
  int unsigned           group_idle_time;
  int unsigned           group_returned;
  int unsigned           group_resends;
  logic [RingW-1:0]      group_tx[$];
  ring_flit_t            group_held[$];
  ring_flit_t            splice_flit;
  logic                  splice_inject;
  logic                  splice_open;
  logic                  strip_q;
  logic                  strip;
  logic [RingW-1:0]      resp_words[$];
  int                    splice_left;
  resp_code_e            group_last_code;
  int unsigned           group_status_count;
  int unsigned           group_cut;
  logic                  session_cut;

  initial begin
    group_release = 1'b0;
    group_last_code = RESP_OK;
    group_status_count = 0;
    session_cut = 1'b0;
    group_returned = 0;
    group_resends = 0;
    group_clear();
  end

  function automatic void group_clear();
    group_pending.delete();
    group_window.delete();
    group_tx.delete();
    group_held.delete();
    resp_words.delete();
    group_send_from = 0;
    group_next_seq = 0;
    group_need_sync = 1'b1;
    group_counted = 1'b0;
    group_idle_time = 0;
    splice_flit = '0;
    splice_inject = 1'b0;
    splice_open = 1'b0;
  endfunction

  function automatic logic group_idle();
    return group_pending.size() == 0 && group_window.size() == 0 && group_tx.size() == 0;
  endfunction

  function automatic void group_queue(input pkt_op_e op, input logic [RegAddrW-1:0] addr,
                                      input logic [31:0] words[$]);
    group_entry_t entry;
    entry.op = op;
    entry.seq = 0;
    entry.addr = addr;
    entry.len = words.size();
    entry.data = '0;
    foreach (words[n]) entry.data[n] = words[n];
    group_pending.push_back(entry);
  endfunction

  // Words of one packet; a share of them leave with a corrupted CRC
  function automatic void group_push(input group_entry_t entry, input logic [NodeW-1:0] mask);
    pkt_hdr_t hdr;
    logic [CrcW-1:0] crc;
    logic [RingW-1:0] words[$];
    hdr = '0;
    hdr.dst = mask;
    hdr.src = HostNode;
    hdr.op = entry.op;
    hdr.seq = SeqW'(entry.seq);
    hdr.len = LenW'(entry.len);
    hdr.addr = entry.addr;
    words.push_back(hdr);
    for (int n = 0; n < entry.len; n++) words.push_back(entry.data[n]);
    crc = CrcInit;
    foreach (words[n]) crc = crc16_step(crc, words[n], RingW);
    crc = crc16_step(crc, {RESP_OK, 16'h0000}, RespCodeW);
    if ($urandom_range(99, 0) < group_corrupt_pct) crc = crc ^ 16'h0100;
    words.push_back({RESP_OK, crc});
    foreach (words[n]) group_tx.push_back(words[n]);
  endfunction

  // Window of the group stream with domain 0 as the member that acknowledges
  function automatic void group_admit();
    group_entry_t entry;
    if (group_window.size() >= GroupWindow || group_send_from != group_window.size()) return;
    if (group_pending.size() == 0) return;
    if (group_need_sync) begin
      if (group_window.size() != 0) return;
      entry.op = OP_GSYNC;
      entry.addr = '0;
      entry.len = 0;
      entry.data = '0;
      group_sync_seq = group_next_seq;
      group_counted = 1'b0;
      group_need_sync = 1'b0;
    end else begin
      if (group_window.size() > 0 && group_window[0].op == OP_GSYNC) return;
      entry = group_pending.pop_front();
    end
    entry.seq = group_next_seq;
    group_next_seq = (group_next_seq + 1) % 16;
    group_window.push_back(entry);
  endfunction

  task automatic group_response(input pkt_hdr_t hdr, input resp_code_e code);
    /*verilator no_inline_task*/
    resp_addr_t field;
    int unsigned distance;
    field = resp_addr_t'(hdr.addr);
    if (hdr.op == OP_STATUS) begin
      group_last_code = code;
      group_status_count++;
    end
    if (field.reserved != '0) report($sformatf("response addr %03h", hdr.addr));
    if (!group_counted && field.gack == SeqW'(group_sync_seq + 1)) group_counted = 1'b1;
    if (group_window.size() == 0) return;
    // A NACK from the member before it is counted resends from the GSYNC
    if (!group_counted) begin
      if (hdr.op == OP_NACK) group_resend(0);
      return;
    end
    distance = (int'(field.gack) - int'(group_window[0].seq) + 16) % 16;
    if (distance > group_window.size()) begin
      if (hdr.op == OP_NACK) group_resend(0);
      return;
    end
    for (int n = 0; n < distance; n++) begin
      void'(group_window.pop_front());
      if (group_send_from > 0) group_send_from--;
      group_idle_time = 0;
    end
    if (hdr.op == OP_NACK) group_resend(0);
  endtask

  function automatic void group_resend(input int unsigned from);
    if (from < group_send_from) begin
      group_send_from = from;
      group_resends++;
    end
  endfunction

  // Responses and returning group packets on the way to the host
  always_comb begin
    pkt_hdr_t hdr;
    hdr = pkt_hdr_t'(domain_host_flit.data);
    strip = strip_q;
    if (domain_host_flit.valid && domain_host_flit.sop) strip = group_mode && is_group_op(hdr.op);
    ring_host_flit = (domain_host_flit.valid && !strip) ? domain_host_flit : '0;
  end

  always @(posedge clk) begin
    if (!rst_n) strip_q <= 1'b0;
    else if (domain_host_flit.valid) strip_q <= strip && !domain_host_flit.eop;
  end

  assign ring_domain_flit = group_mode ? splice_flit : host_domain_flit;

  // Outputs change at the falling edge, like the other drivers of the bench
  always @(negedge clk) begin
    logic [CrcW-1:0] crc;
    pkt_hdr_t hdr;
    if (group_release) begin
      rst_n = 1'b1;
      group_release = 1'b0;
    end
    if (!group_mode || !rst_n) begin
      splice_flit = '0;
      splice_inject = 1'b0;
      splice_open = 1'b0;
      group_held.delete();
    end else begin
      // returning words
      if (domain_host_flit.valid) begin
        if (domain_host_flit.sop) resp_words.delete();
        resp_words.push_back(domain_host_flit.data);
        if (domain_host_flit.eop) begin
          hdr = pkt_hdr_t'(resp_words[0]);
          crc = CrcInit;
          for (int n = 0; n < resp_words.size() - 1; n++) crc = crc16_step(crc, resp_words[n], RingW);
          crc = crc16_step(crc, resp_words[resp_words.size()-1], RespCodeW);
          if (crc == resp_words[resp_words.size()-1][CrcW-1:0]) begin
            if (is_group_op(hdr.op)) group_returned++;
            else if (hdr.op inside {OP_STATUS, OP_NACK})
              group_response(hdr, resp_code_e'(resp_words[resp_words.size()-1][31:16]));
          end
        end
      end

      group_admit();
      if (group_window.size() > 0 && ++group_idle_time > GroupTimeout) begin
        group_idle_time = 0;
        group_resend(0);
      end
      if (group_tx.size() == 0 && group_send_from < group_window.size()) begin
        group_push(group_window[group_send_from], group_mask);
        group_send_from++;
      end

      // host words wait behind an insertion, in order
      if (host_domain_flit.valid) group_held.push_back(host_domain_flit);
      if (!splice_inject && !splice_open && group_held.size() == 0 && group_tx.size() > 0)
        splice_inject = 1'b1;
      if (!splice_inject && !splice_open && group_held.size() == 1 && group_held[0].sop &&
          group_tx.size() > 0)
        splice_inject = 1'b1;
      splice_flit = '0;
      if (splice_inject) begin
        splice_flit.valid = 1'b1;
        splice_flit.sop = !splice_open;
        splice_flit.data = group_tx.pop_front();
        hdr = pkt_hdr_t'(splice_flit.data);
        splice_open = 1'b1;
        if (splice_flit.sop) splice_left = (hdr.op == OP_GWRITE) ? int'(hdr.len) + 1 : 1;
        else splice_left--;
        if (!splice_flit.sop && splice_left == 0) begin
          splice_flit.eop = 1'b1;
          splice_open = 1'b0;
          splice_inject = 1'b0;
        end
      end else if (group_held.size() > 0) begin
        splice_flit = group_held.pop_front();
        splice_open = splice_flit.valid && !splice_flit.eop;
      end
    end
  end

  // Queues a group write and returns, as write_words returns once the beats are taken
  task automatic group_write(input logic [RegAddrW-1:0] addr, input logic [31:0] words[$]);
    /*verilator no_inline_task*/
    group_queue(OP_GWRITE, addr, words);
  endtask

  task automatic wait_group_idle();
    /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while (!group_idle()) begin
      @(negedge clk);
      if (cycle - start > 50000) abandon("group stream not acknowledged");
    end
  endtask

  // After a group START the domain waits isolated for GO. WAIT_GO reaches the
  // host by STATUS without a poll, because the GSYNC counts as the first SYNC.
  localparam int unsigned GoStatusBound = 2000;

  int unsigned go_delay_max;

  task automatic group_go();
    /*verilator no_inline_task*/
    int unsigned start;
    int unsigned delay;
    logic [31:0] words[$];
    start = cycle;
    forever begin
      @(negedge clk);
      if (host_status_valid[0] && host_status[0].tag == session_tag) begin
        if (host_status[0].state == SESS_WAIT_GO) break;
        if (host_status[0].state inside {SESS_RUN, SESS_DRAIN}) begin
          report($sformatf("group session in %s before GO", host_status[0].state.name()));
          return;
        end
        // stopped before GO, by an abort or an isolation error
        if (host_status[0].state inside {SESS_RESTORE, SESS_ENDED}) begin
          if (mon_pulses != 0 || mem_test_cycles != 0) report("group session ran before GO");
          return;
        end
      end
      if (cycle - start > GoStatusBound) begin
        report($sformatf("no STATUS with WAIT_GO within %0d cycles of START", GoStatusBound));
        break;
      end
    end
    delay = $urandom_range(go_delay_max, 0);
    repeat (delay) begin
      @(negedge clk);
      if (mon_pulses != 0) report("shift pulse in WAIT_GO");
    end
    if (mon_pulses != 0) report("shift pulse before GO");
    if (mem_test_cycles != 0) report("memory test before GO");
    if (!dom_iso_req) report("domain released in WAIT_GO");
    words = {32'h0000_0001};
    group_write(EpGo, words);
  endtask

  task automatic wait_unicast_idle();
    /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while (cpl_received != req_issued) begin
      @(negedge clk);
      if (cycle - start > 50000) abandon("requests of the domain channel not completed");
    end
  endtask

  // ==========================================================================
  // Status words
  // ==========================================================================

  logic         [TagW-1:0] session_tag;
  logic                    session_open;
  status_word_t            latest_status;
  logic                    status_fresh;
  int unsigned             last_status_cycle;

  initial begin
    session_tag = 8'h40;
    session_open = 1'b0;
    status_fresh = 1'b0;
    last_status_cycle = 0;
  end

  always @(negedge clk) begin
    if (host_status_valid[0] && session_open && host_status[0].tag == session_tag) begin
      latest_status = host_status[0];
      status_fresh = 1'b1;
      last_status_cycle = cycle;
    end
  end

  // ==========================================================================
  // Session end reported without a poll
  // ==========================================================================

  // From the fall of the isolation acknowledge at the release to the STATUS
  // with state ENDED at the host, as for the STATUS of an applied WRITE
  localparam int unsigned EndStatusBound = 300;

  logic        end_watch;
  logic        end_due;
  int unsigned end_due_cycle;
  logic        iso_ack_prev;

  initial begin
    end_watch = 1'b0;
    end_due = 1'b0;
    end_due_cycle = 0;
    iso_ack_prev = 1'b0;
  end

  always @(negedge clk) begin
    if (end_watch && host_status_valid[0] && host_status[0].tag == session_tag &&
        host_status[0].state == SESS_ENDED) begin
      end_watch = 1'b0;
      end_due   = 1'b0;
    end
    if (end_watch && !end_due && iso_ack_prev && !dom_iso_ack) begin
      end_due = 1'b1;
      end_due_cycle = cycle;
    end
    iso_ack_prev = dom_iso_ack;
    if (end_due && cycle - end_due_cycle > EndStatusBound) begin
      report($sformatf("no STATUS with state ENDED within %0d cycles of the domain release",
                       EndStatusBound));
      end_watch = 1'b0;
      end_due   = 1'b0;
    end
  end

  // ==========================================================================
  // Scan monitor
  // ==========================================================================

  logic        mon_armed;
  int unsigned mon_patterns;
  int unsigned mon_length;
  int unsigned mon_divider;
  int unsigned mon_settle;
  logic        mon_exact;
  int unsigned mon_pulses;
  int unsigned mon_last_pulse;
  int unsigned mon_captures;
  int unsigned mon_last_capture;
  int unsigned mon_phase_start  [$];
  int unsigned mon_interval_min;
  int unsigned mon_interval_max;
  int unsigned mon_late_phase;
  int unsigned mon_late_sent;
  logic        mon_late_armed;
  logic        mon_late_seen;
  logic        mon_aborted;
  int unsigned mon_abort_cycle;

  initial begin
    mon_armed = 1'b0;
    mon_late_armed = 1'b0;
    mon_aborted = 1'b0;
    mon_abort_cycle = 0;
  end

  // Sequence monitor, with the start, abort, busy and seed pop of the endpoint's ports
  logic        scan_armed;
  logic        mon_los;
  int unsigned mon_reseed;
  int unsigned scan_errors;
  logic        scan_started;
  logic        scan_done;
  int unsigned scan_pulses;
  int unsigned scan_captures;
  int unsigned scan_seed_pops;
  int unsigned scan_wait_cycles;
  int unsigned scan_pattern_min;
  int unsigned scan_pattern_max;
  int unsigned scan_session_cycles;
  logic        scan_abort_seen;
  int unsigned scan_abort_part;
  int unsigned scan_abort_phase;
  int unsigned scan_abort_cycle;

  initial begin
    scan_armed = 1'b0;
    mon_los = 1'b0;
    mon_reseed = 1;
  end

  tb_cluster_scan_monitor u_scan_monitor (
      .clk              (clk),
      .cycle            (cycle),
      .armed            (scan_armed),
      .launch_shift     (mon_los),
      .patterns         (mon_patterns),
      .length           (mon_length),
      .divider          (mon_divider),
      .settle           (mon_settle),
      .reseed           (mon_reseed),
      .dom_clk_en       (dom_clk_en),
      .dom_scan_en      (dom_scan_en),
      .ep_seq_start_p   (u_domain.u_ep.ep_seq_start_p),
      .ep_seq_abort     (u_domain.u_ep.ep_seq_abort),
      .seq_ep_busy      (u_domain.u_ep.seq_ep_busy),
      .seq_ep_seed_pop_p(u_domain.u_ep.seq_ep_seed_pop_p),
      .errors           (scan_errors),
      .started          (scan_started),
      .done             (scan_done),
      .pulses           (scan_pulses),
      .captures         (scan_captures),
      .seed_pops        (scan_seed_pops),
      .wait_cycles      (scan_wait_cycles),
      .pattern_min      (scan_pattern_min),
      .pattern_max      (scan_pattern_max),
      .session_cycles   (scan_session_cycles),
      .abort_seen       (scan_abort_seen),
      .abort_part       (scan_abort_part),
      .abort_phase      (scan_abort_phase),
      .abort_cycle      (scan_abort_cycle)
  );

  // ==========================================================================
  // Abort aimed at one cycle
  // ==========================================================================

  // Codes of the monitor's parts for a shift pulse, the launch and the capture cycle
  localparam int unsigned PartShift = 3;
  localparam int unsigned PartLaunch = 4;
  localparam int unsigned PartCapture = 5;

  // Case code 1 aims at the launch of a pattern and 2 at its capture. The
  // line rises so that the sequencer abort is first high in that cycle.
  int unsigned abort_part;
  int unsigned abort_phase;
  int unsigned abort_part_cycle;

  initial abort_part = 0;

  function automatic int unsigned launch_offset();
    if (mon_los) return (mon_length - 1) * mon_divider;
    return mon_length * mon_divider + mon_settle;
  endfunction

  always @(negedge clk) begin
    int unsigned target;
    if (abort_part != 0 && !sched_abort && mon_phase_start.size() > abort_phase) begin
      target = mon_phase_start[abort_phase] + launch_offset() + abort_part - 1 - AbortToSequencer;
      if (cycle == target) begin
        sched_abort = 1'b1;
        mon_abort_cycle = cycle;
        mon_aborted = 1'b1;
        abort_part_cycle = cycle;
        $display("[%0d] abort raised for the %s cycle of pattern %0d", cycle,
                 (abort_part == 1) ? "launch" : "capture", abort_phase);
      end else if (cycle > target) begin
        report($sformatf("abort for pattern %0d set too late to meet its cycle", abort_phase));
        abort_part = 0;
      end
    end
  end

  // Sequence monitor results of a session
  task automatic check_scan_monitor(input int unsigned flags, input int unsigned patterns,
                                    input int unsigned length, input int unsigned seed_count);
    /*verilator no_inline_task*/
    int unsigned expected_part;
    if (scan_errors != 0) report($sformatf("scan monitor: %0d deviations", scan_errors));
    if (flags[FlagAbort]) begin
      if (scan_started && !scan_abort_seen) report("sequencer abort not seen after the start");
      if (scan_abort_seen)
        $display("ABORT_MET %s part=%0d pattern=%0d", mon_los ? "LOS" : "LOC", scan_abort_part,
                 scan_abort_phase);
      if (flags[FlagAbortPart]) begin
        expected_part = (abort_part == 2) ? PartCapture : PartLaunch;
        if (!scan_abort_seen)
          report("sequencer abort not seen");
        else if (scan_abort_part != expected_part || scan_abort_phase != abort_phase)
          report($sformatf("sequencer abort met part %0d of pattern %0d, expected part %0d of %0d",
                           scan_abort_part, scan_abort_phase, expected_part, abort_phase));
        if (scan_abort_seen && scan_abort_cycle != abort_part_cycle + AbortToSequencer)
          report($sformatf("sequencer abort %0d cycles after the abort line, expected %0d",
                           scan_abort_cycle - abort_part_cycle, AbortToSequencer));
        $display("ABORT_PART %s L=%0d D=%0d S=%0d part=%0d pattern=%0d latency=%0d",
                 mon_los ? "LOS" : "LOC", length, mon_divider, mon_settle, scan_abort_part,
                 scan_abort_phase, scan_abort_cycle - abort_part_cycle);
      end
    end else begin
      if (!scan_done) report("scan monitor did not see the end of the sequence");
      if (scan_pulses != (patterns + 1) * length)
        report($sformatf("scan monitor: %0d shift pulses, expected %0d", scan_pulses,
                         (patterns + 1) * length));
      if (scan_captures != patterns)
        report($sformatf("scan monitor: %0d capture phases, expected %0d", scan_captures,
                         patterns));
      if (scan_seed_pops != seed_count)
        report($sformatf("scan monitor: %0d seed pops, expected %0d", scan_seed_pops, seed_count));
      $display("SESSION_TIME %s P=%0d L=%0d D=%0d S=%0d cycles=%0d waits=%0d", mon_los ? "LOS" :
               "LOC", patterns, length, mon_divider, mon_settle, scan_session_cycles,
               scan_wait_cycles);
    end
    abort_part = 0;
    scan_armed = 1'b0;
  endtask

  // Abort a fixed number of cycles after the isolation acknowledge, to meet
  // the start of the run cycle by cycle
  logic        abort_after_ack;
  int unsigned abort_ack_delay;
  int unsigned abort_ack_cycles;

  initial abort_after_ack = 1'b0;

  always @(negedge clk) begin
    if (abort_after_ack && !sched_abort && dom_iso_req && dom_iso_ack) begin
      if (abort_ack_cycles >= abort_ack_delay) begin
        sched_abort = 1'b1;
        mon_abort_cycle = cycle;
        mon_aborted = 1'b1;
        $display("[%0d] abort raised %0d cycles after the isolation acknowledge", cycle,
                 abort_ack_cycles);
      end
      abort_ack_cycles++;
    end
  end

  function automatic int unsigned pattern_time();
    if (mon_los) return (mon_length - 1) * mon_divider + 2 + mon_settle;
    return mon_length * mon_divider + 2 + 2 * mon_settle;
  endfunction

  function automatic int unsigned capture_pulses();
    return mon_los ? 1 : 2;
  endfunction

  // Cycles from the last shift pulse to a capture pulse
  function automatic int unsigned capture_distance(input int unsigned pulse);
    if (mon_los) return 1;
    return mon_divider + mon_settle + pulse - 1;
  endfunction

  always @(posedge clk) begin
    int unsigned total;
    int unsigned phase;
    int unsigned interval;
    int unsigned since;
    if (mon_armed && mon_aborted) begin
      if (dom_clk_en && dom_scan_en && cycle > mon_abort_cycle + AbortLatency)
        report($sformatf("shift pulse %0d cycles after the abort", cycle - mon_abort_cycle));
    end else if (mon_armed) begin
      total = (mon_patterns + 1) * mon_length;
      if (dom_clk_en && dom_scan_en) begin
        if (!(dom_iso_req && dom_iso_ack)) report("shift pulse on a domain not isolated");
        if (mon_pulses >= total) begin
          report($sformatf("shift pulse %0d beyond the %0d of the session", mon_pulses, total));
        end else if (mon_pulses % mon_length == 0) begin
          phase = mon_pulses / mon_length;
          if (phase > 0) begin
            interval = cycle - mon_phase_start[phase-1];
            if (mon_captures != capture_pulses())
              report($sformatf("pattern %0d: %0d capture pulses", phase - 1, mon_captures));
            if (interval < pattern_time())
              report(
                  $sformatf(
                  "pattern %0d: %0d cycles, shorter than %0d", phase - 1, interval, pattern_time()
                  ));
            if (mon_exact && interval != pattern_time())
              report($sformatf(
                     "pattern %0d: %0d cycles, expected %0d", phase - 1, interval, pattern_time()));
            if (mon_exact && interval > mon_length * mon_divider + 6)
              report($sformatf("pattern %0d: %0d cycles, over L*D + 6", phase - 1, interval));
            if (interval < mon_interval_min) mon_interval_min = interval;
            if (interval > mon_interval_max) mon_interval_max = interval;
            if (mon_late_armed && phase == mon_late_phase) begin
              mon_late_seen = 1'b1;
              if (interval <= pattern_time())
                report($sformatf("late seed did not stall pattern %0d", phase));
            end
          end
          if (mon_late_armed && phase == mon_late_phase && (mon_late_sent == 0 || cycle <= mon_late_sent))
            report($sformatf("shift phase %0d started before its seed was sent", phase));
          mon_phase_start.push_back(cycle);
          mon_captures = 0;
        end else if (cycle - mon_last_pulse != mon_divider) begin
          report($sformatf(
                 "shift pulse %0d: %0d cycles after the previous, expected %0d",
                 mon_pulses,
                 cycle - mon_last_pulse,
                 mon_divider
                 ));
        end
        mon_last_pulse = cycle;
        mon_pulses++;
      end else if (mon_pulses > 0 && mon_pulses < total) begin
        since = cycle - mon_last_pulse;
        if (mon_pulses % mon_length != 0) begin
          if (dom_clk_en) report("capture pulse inside a shift phase");
          if (!dom_scan_en) report("scan enable low inside a shift phase");
        end else if (dom_clk_en) begin
          mon_captures++;
          if (dom_scan_en) report("clock enable in the capture phase with scan enable high");
          if (since != capture_distance(mon_captures))
            report($sformatf(
                   "capture pulse %0d at %0d cycles after the last shift, expected %0d",
                   mon_captures,
                   since,
                   capture_distance(mon_captures)
                   ));
          if (mon_captures > capture_pulses()) report("more capture pulses than the mode has");
          mon_last_capture = cycle;
        end else if (mon_captures == 0 && mon_los) begin
          report("no capture pulse in the cycle after the launch");
        end else if (mon_captures == 0) begin
          if (since < mon_divider && !dom_scan_en)
            report("scan enable fell before the shift slot ended");
          if (since >= mon_divider && dom_scan_en)
            report("scan enable high in the launch settle time");
        end else if (mon_captures == capture_pulses()) begin
          if (cycle - mon_last_capture <= mon_settle && !dom_scan_en)
            report("scan enable low in the settle time after capture");
        end
      end
    end
  end

  // ==========================================================================
  // Function mode between sessions
  // ==========================================================================

  logic outside_check;

  initial outside_check = 1'b0;

  always @(posedge clk) begin
    if (outside_check && !(dom_clk_en && !dom_scan_en))
      report($sformatf("outside a test: clock enable %0d, scan enable %0d", dom_clk_en, dom_scan_en
             ));
  end

  // ==========================================================================
  // Scan inputs
  // ==========================================================================

  // dom_scan_in changes only at the edge that starts a shift pulse cycle, so
  // a new value must show in a cycle with both enables high. The cycle after
  // a cluster reset is left out, because the reset clears the register.
  logic [NumChains-1:0] scan_in_last;
  logic                 scan_in_known;

  initial scan_in_known = 1'b0;

  always @(posedge clk) begin
    if (!u_domain.cluster_rst_n) begin
      scan_in_known = 1'b0;
    end else begin
      if (scan_in_known && dom_scan_in !== scan_in_last && !(dom_clk_en && dom_scan_en))
        report($sformatf("dom_scan_in changed, %0d bits, in a cycle with enables %0d %0d",
                         $countones(dom_scan_in ^ scan_in_last), dom_clk_en, dom_scan_en));
      scan_in_last  = dom_scan_in;
      scan_in_known = 1'b1;
    end
  end

  // No shift pulse starts after the cycle in which the sequencer first sees
  // an abort, so from the next edge to the end of the session dom_scan_in
  // must show the value of that cycle
  logic                 scan_hold_armed;
  logic                 scan_hold_taken;
  logic [NumChains-1:0] scan_hold_value;
  int unsigned          scan_hold_cycles;
  int unsigned          scan_hold_errors;

  initial begin
    scan_hold_armed = 1'b0;
    scan_hold_taken = 1'b0;
  end

  always @(posedge clk) begin
    if (scan_hold_armed && scan_hold_taken) begin
      scan_hold_cycles++;
      if (dom_scan_in !== scan_hold_value) begin
        scan_hold_errors++;
        if (scan_hold_errors <= 4)
          report($sformatf("dom_scan_in %0d cycles after the abort: %0d bits not held",
                           scan_hold_cycles, $countones(dom_scan_in ^ scan_hold_value)));
      end
    end else if (scan_hold_armed && u_domain.u_ep.ep_seq_abort) begin
      scan_hold_taken = 1'b1;
      scan_hold_value = dom_scan_in;
    end
  end

  // The abort must have met a shift pulse of the phase the case aims at, so
  // that without it a further pulse would have come in the next cycle
  task automatic scan_in_hold_check(input int unsigned phase);
    /*verilator no_inline_task*/
    scan_hold_armed = 1'b0;
    if (!scan_hold_taken) begin
      report("dom_scan_in hold: the sequencer abort was not seen");
    end else begin
      if (scan_abort_part != PartShift || scan_abort_phase != phase)
        report($sformatf("dom_scan_in hold: abort met part %0d of phase %0d, %s %0d",
                         scan_abort_part, scan_abort_phase, "expected a shift pulse of phase",
                         phase));
      if (scan_hold_cycles < AbortLatency)
        report($sformatf("dom_scan_in hold: only %0d cycles watched", scan_hold_cycles));
    end
    $display("SCAN_IN_HOLD phase=%0d cycles=%0d changed=%0d", scan_abort_phase, scan_hold_cycles,
             scan_hold_errors);
  endtask

  // ==========================================================================
  // Isolation and reset order
  // ==========================================================================

  logic iso_req_q;
  logic reset_done;
  logic rst_seen;
  int unsigned rst_high_cycles;

  initial begin
    iso_req_q = 1'b0;
    reset_done = 1'b0;
    rst_seen = 1'b0;
    rst_high_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dom_iso_req && !iso_req_q) begin
        reset_done <= 1'b0;
        rst_seen   <= 1'b0;
      end
      if (dom_rst_req && !dom_iso_req) report("reset requested on a domain not isolated");
      if (dom_rst_req && dom_rst_ack) rst_seen <= 1'b1;
      if (rst_seen && !dom_rst_req && !dom_rst_ack) reset_done <= 1'b1;
      if (!dom_iso_req && iso_req_q && !reset_done)
        report("isolation released before reset completed");
      rst_high_cycles <= dom_rst_req ? rst_high_cycles + 1 : 0;
      if (rst_high_cycles > 2 && !dom_clk_en) report("clock enable low during domain reset");
      iso_req_q <= dom_iso_req;
    end
  end

  // ==========================================================================
  // Case file
  // ==========================================================================

  logic [31:0] case_mem[CaseWords];
  int unsigned case_ptr;

  function automatic logic [31:0] next_word();
    next_word = case_mem[case_ptr];
    case_ptr++;
  endfunction

  // ==========================================================================
  // Scan-out errors
  // ==========================================================================

  // An error inverts the scan output of its chains in the cycle of one shift
  // pulse, numbered from the first pulse of the session. The compare unit
  // registers the scan outputs at the end of that cycle.
  logic        [NumChains-1:0] scan_error_map[int unsigned];
  logic                        scan_error_armed;
  int unsigned                 scan_error_pulses;

  initial begin
    scan_error_armed = 1'b0;
    scan_error_pulses = 0;
    scan_out_error = '0;
    iso_ack_hold = 1'b0;
  end

  always @(posedge clk) begin
    if (scan_error_armed && dom_clk_en && dom_scan_en) scan_error_pulses++;
  end

  always @(negedge clk) begin
    if (scan_error_armed && dom_clk_en && dom_scan_en && scan_error_map.exists(scan_error_pulses))
      scan_out_error = scan_error_map[scan_error_pulses];
    else scan_out_error = '0;
  end

  // ==========================================================================
  // Failing-chain capture
  // ==========================================================================

  localparam int unsigned BufChainLsb = 20;
  localparam int unsigned BufBusy = 16;
  localparam int unsigned BufStall = 17;
  localparam int unsigned BufCmpIdle = 18;
  localparam int unsigned HeadChainBit = 28;

  localparam int unsigned HoldArmed = 0;
  localparam int unsigned HoldSettle = 1;
  localparam int unsigned HoldWait = 2;
  localparam int unsigned HoldDone = 3;

  logic                 session_chain;
  logic [NumChains-1:0] chain_table   [$];
  logic [NumChains-1:0] chain_expected[$];
  int unsigned          chain_drained;
  int unsigned          chain_flagged;
  logic                 chain_hint;
  int unsigned          status_fail_count;
  logic                 chain_wait_watch;
  int unsigned          chain_wait_errors;

  initial begin
    session_chain = 1'b0;
    chain_hint = 1'b0;
    status_fail_count = 0;
    chain_wait_watch = 1'b0;
    chain_wait_errors = 0;
  end

  // Every clock enable stays low while the sequencer waits for the chain buffer
  always @(posedge clk) begin
    if (chain_wait_watch && (dom_clk_en || !dom_scan_en)) chain_wait_errors++;
  end

  function automatic string chain_list(input logic [NumChains-1:0] bits);
    string text;
    int unsigned count;
    text = "";
    count = 0;
    for (int c = 0; c < NumChains; c++) begin
      if (bits[c]) begin
        if (count < 8) text = {text, $sformatf(" %0d", c)};
        count++;
      end
    end
    if (count > 8) text = {text, $sformatf(" and %0d more", count - 8)};
    if (count == 0) text = " none";
    return text;
  endfunction

  function automatic logic [NumChains-1:0] next_vector();
    logic [NumChains-1:0] vector;
    for (int n = 0; n < ChainWords; n++) vector[32*n+:32] = next_word();
    return vector;
  endfunction

  // EP_CHAIN0 to EP_CHAIN15 in four READs of four words
  task automatic read_chain(output logic [NumChains-1:0] vector);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    for (int q = 0; q < ChainWords / 4; q++) begin
      read_words(EpChainBase + RegAddrW'(4 * q), 4, data);
      for (int n = 0; n < 4; n++) vector[128*q+32*n+:32] = data[n];
    end
  endtask

  task automatic expect_chain_zero(input string step);
    /*verilator no_inline_task*/
    logic [NumChains-1:0] vector;
    read_chain(vector);
    if (vector != '0) report($sformatf("%s: chain registers not zero, chains%s", step,
                                       chain_list(vector)));
  endtask

  task automatic expect_chain_count(input int unsigned count, input string step);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    read_words(EpBuffers, 1, data);
    if (data[0][BufChainLsb+:ChainCountW] != ChainCountW'(count))
      report($sformatf("%s: EP_BUFFERS %08h, chain count %0d, expected %0d", step, data[0],
                       data[0][BufChainLsb+:ChainCountW], count));
  endtask

  // Reads the fail FIFO head with its chain vector and checks both against
  // the model's next failing window; the entry is removed when asked
  task automatic drain_chain_entry(input logic [31:0] exp_fail[$], input int unsigned exp_entries,
                                   input logic remove, output logic head_valid);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    logic [NumChains-1:0] vector;
    logic [NumChains-1:0] table_bits;
    logic [31:0] words[$];
    int unsigned n;
    read_words(EpFailHead, 4, data);
    head_valid = data[0][31];
    if (!head_valid) return;
    n = chain_drained;
    read_chain(vector);
    if (!data[0][HeadChainBit]) report($sformatf("fail entry %0d without the chain flag", n));
    if (n >= exp_entries) begin
      report($sformatf("fail entry %0d beyond the %0d failing windows", n, exp_entries));
    end else begin
      if (data[0][23:16] != 8'(n))
        report($sformatf("fail entry %0d has index %0d", n, data[0][23:16]));
      if (data[0][15:0] != exp_fail[4*n][15:0] || data[1][15:0] != exp_fail[4*n+1][15:0] ||
          data[2] != exp_fail[4*n+2] || data[3] != exp_fail[4*n+3])
        report($sformatf(
               "fail entry %0d: window %0d pattern %0d sig %08h%08h, expected %0d %0d %08h%08h",
               n, data[0][15:0], data[1][15:0], data[3], data[2], exp_fail[4*n],
               exp_fail[4*n+1], exp_fail[4*n+3], exp_fail[4*n+2]));
      table_bits = chain_table[exp_fail[4*n]];
      if (vector != chain_expected[n])
        report($sformatf("window %0d: failing chains%s, model%s (chain bits%s differ)",
                         exp_fail[4*n], chain_list(vector ^ table_bits),
                         chain_list(chain_expected[n] ^ table_bits),
                         chain_list(vector ^ chain_expected[n])));
      if (chain_expected[n] != table_bits) chain_flagged++;
    end
    if (remove) begin
      words = {32'(data[0][23:16])};
      write_words(EpFailRemove, words);
      chain_drained++;
    end
  endtask

  // The chain buffer is full and the sequencer waits at a phase boundary,
  // with a golden entry present, so the held-snapshot rule alone keeps it
  task automatic chain_hold_check(input logic [31:0] exp_fail[$], input int unsigned exp_entries);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t status;
    logic head_valid;
    read_words(EpBuffers, 1, data);
    $display("[%0d] chain buffer full at shift pulse %0d: EP_BUFFERS %08h", cycle, mon_pulses,
             data[0]);
    if (data[0][BufChainLsb+:ChainCountW] != ChainCountW'(ChainBufDepth))
      report($sformatf("chain buffer wait: chain count %0d, expected %0d",
                       data[0][BufChainLsb+:ChainCountW], ChainBufDepth));
    if (!data[0][BufBusy] || !data[0][BufStall] || data[0][BufCmpIdle])
      report($sformatf("chain buffer wait: EP_BUFFERS %08h, expected busy, stall and compare busy",
                       data[0]));
    if (data[0][9:8] == '0) report("chain buffer wait: no golden entry buffered");
    read_words(EpStatus, 1, data);
    status = data[0];
    if (status.state != SESS_RUN || status.fail_count != FailCountW'(ChainBufDepth))
      report($sformatf("chain buffer wait: EP_STATUS %08h, expected RUN with %0d fail entries",
                       data[0], ChainBufDepth));
    if (mon_pulses % mon_length != 0 || mon_pulses >= (mon_patterns + 1) * mon_length)
      report($sformatf("chain buffer wait at shift pulse %0d, not before a shift phase",
                       mon_pulses));
    drain_chain_entry(exp_fail, exp_entries, 1'b0, head_valid);
    if (!head_valid) report("chain buffer wait: fail FIFO head not valid");
  endtask

  // From an accepted START until the sequencer starts, the fail and chain
  // fields read zero. The bench holds the isolation acknowledge to look.
  task automatic expect_start_fields();
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t status;
    wait_unicast_idle();
    if (!dom_iso_req) report("START did not isolate the domain");
    read_words(EpStatus, 1, data);
    status = data[0];
    if (status.state != SESS_ISOLATE || status.fail_count != 0 || status.fail_overflow)
      report($sformatf("after START: EP_STATUS %08h, expected ISOLATE with an empty fail FIFO",
                       data[0]));
    read_words(EpFailHead, 4, data);
    if (data[3:0] != '0)
      report($sformatf("after START: fail head %08h %08h %08h %08h, expected zero", data[0],
                       data[1], data[2], data[3]));
    expect_chain_zero("after START");
    expect_chain_count(0, "after START");
    if (scan_started || mon_pulses != 0) report("sequencer started before the isolation acknowledge");
    if (!dom_iso_req) report("isolation request fell while the acknowledge was held");
    $display("[%0d] fail and chain fields zero in ISOLATE", cycle);
    iso_ack_hold = 1'b0;
  endtask

  // Entries left by an abort stay readable and removable
  task automatic chain_after_abort(input logic [31:0] exp_fail[$], input int unsigned exp_entries,
                                   input int unsigned removes, input logic held);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t status;
    logic head_valid;
    int unsigned left;
    left = held ? ChainBufDepth : 0;
    read_words(EpStatus, 1, data);
    status = data[0];
    if (status.fail_count != FailCountW'(left))
      report($sformatf("after the abort: fail count %0d, expected %0d", status.fail_count, left));
    expect_chain_count(left, "after the abort");
    for (int r = 0; r < removes && r < left; r++) begin
      drain_chain_entry(exp_fail, exp_entries, 1'b1, head_valid);
      if (!head_valid) report($sformatf("after the abort: fail entry %0d missing", r));
    end
    if (removes < left) begin
      drain_chain_entry(exp_fail, exp_entries, 1'b0, head_valid);
      if (!head_valid) report($sformatf("after the abort: fail entry %0d missing", removes));
    end else begin
      expect_chain_zero("after the abort and the removes");
    end
    expect_chain_count(left > removes ? left - removes : 0, "after the removes");
    $display("[%0d] session %0d: %0d chain entries after the abort, %0d removed", cycle,
             session_index, left, removes);
  endtask

  // ==========================================================================
  // One session
  // ==========================================================================

  int unsigned seeds_used;
  int unsigned goldens_used;

  task automatic take_status(input status_word_t status, inout logic ended,
                             inout status_word_t final_status);
    /*verilator no_inline_task*/
    if (status.state != SESS_ENDED && status.verdict != VERDICT_NONE)
      report($sformatf("verdict %s shown in state %s", status.verdict.name(), status.state.name()));
    seeds_used += (int'(status.seeds_used_low) - int'(seeds_used)) & 15;
    goldens_used += (int'(status.goldens_used_low) - int'(goldens_used)) & 15;
    status_fail_count = status.fail_count;
    chain_hint = status.fail_count != 0;
    if (session_chain && status.fail_count > ChainBufDepth)
      report($sformatf("%0d fail entries in a chain capture session", status.fail_count));
    if (status.state == SESS_ENDED && !ended) begin
      ended = 1'b1;
      final_status = status;
    end
  endtask

  // Reads the fail FIFO head and removes it, checking it against the model's
  // list of every failing window.
  task automatic drain_entry(input logic [31:0] exp_fail[$], input int unsigned exp_entries,
                             inout int unsigned drained, output logic head_valid);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    logic [31:0] words[$];
    read_words(EpFailHead, 4, data);
    head_valid = data[0][31];
    if (!head_valid) return;
    if (data[0][HeadChainBit]) report($sformatf("fail entry %0d has the chain flag", drained));
    if (drained >= exp_entries) begin
      report($sformatf("fail entry %0d beyond the %0d failing windows", drained, exp_entries));
    end else begin
      if (data[0][23:16] != 8'(drained))
        report($sformatf("drained entry %0d has index %0d", drained, data[0][23:16]));
      if (data[0][15:0] != exp_fail[4*drained][15:0] || data[1][15:0] != exp_fail[4*drained+1][15:0]
          || data[2] != exp_fail[4*drained+2] || data[3] != exp_fail[4*drained+3])
        report($sformatf(
               "drained entry %0d: window %0d pattern %0d, expected %0d %0d",
               drained,
               data[0][15:0],
               data[1][15:0],
               exp_fail[4*drained],
               exp_fail[4*drained+1]
               ));
    end
    words = {32'(data[0][23:16])};
    write_words(EpFailRemove, words);
    drained++;
  endtask

  // Endpoint registers that a refused START must leave as they were
  task automatic read_session_state(output logic [31:0] state[$]);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    state.delete();
    read_words(EpStatus, 1, data);
    state.push_back(data[0]);
    read_words(EpCounts0, 2, data);
    state.push_back(data[0]);
    state.push_back(data[1]);
    read_words(EpBuffers, 1, data);
    state.push_back(data[0]);
    read_words(EpCtrl, 1, data);
    state.push_back(data[0]);
  endtask

  task automatic start_refused(input resp_code_e code, input string step,
                               input logic [31:0] prior[$]);
    /*verilator no_inline_task*/
    logic [31:0] later[$];
    logic [31:0] words[$];
    ep_ctrl_t ctrl;
    int unsigned index;
    chan_cpl_t cpl;
    ctrl = '0;
    ctrl.tag = session_tag + 8'h10;
    ctrl.start = 1'b1;
    words = {ctrl};
    send_request(OP_WRITE, EpCtrl, 1, words, code, index);
    wait_completion(index, cpl);
    repeat (50) @(negedge clk);
    read_session_state(later);
    foreach (prior[n])
      if (later[n] != prior[n])
        report($sformatf("%s: register %0d reads %08h after the refused START, %08h before", step,
                         n, later[n], prior[n]));
    if (dom_iso_req || scan_started || mon_pulses != 0)
      report($sformatf("%s: the refused START isolated or shifted the domain", step));
  endtask

  task automatic push_first_entries(input int unsigned seed_count, input int unsigned golden_count,
                                    input logic [31:0] seed_words[$],
                                    input logic [31:0] golden_words[$]);
    /*verilator no_inline_task*/
    for (int n = 0; n < 2 && n < seed_count; n++) write_words(EpSeedLo, seed_words[3*n:3*n+2]);
    for (int n = 0; n < 2 && n < golden_count; n++)
      write_words(EpGoldenLo, golden_words[2*n:2*n+1]);
  endtask

  // A START that breaks the launch rule of this build. The checks that come
  // first keep their codes: the abort line and a zero pattern count.
  task automatic refused_session(input ep_cfg1_t cfg1, input int unsigned seed_count,
                                 input int unsigned golden_count, input logic [31:0] seed_words[$],
                                 input logic [31:0] golden_words[$]);
    /*verilator no_inline_task*/
    logic [31:0] prior[$];
    logic [31:0] words[$];
    ep_cfg1_t cfg1_zero;
    if (ScanEnOneCycle) abandon("a refused START needs the build with the slow scan enable");
    mon_pulses = 0;
    mon_phase_start.delete();
    scan_armed = 1'b1;

    // full buffers, refused by the launch rule
    push_first_entries(seed_count, golden_count, seed_words, golden_words);
    read_session_state(prior);
    start_refused(RESP_SCAN_EN, "START against the launch rule", prior);

    // a zero pattern count keeps its own code
    cfg1_zero = cfg1;
    cfg1_zero.pattern_count = '0;
    words = {cfg1_zero};
    write_words(EpCfg1, words);
    read_session_state(prior);
    start_refused(RESP_REFUSED, "START with no patterns", prior);
    words = {cfg1};
    write_words(EpCfg1, words);

    // the abort line keeps its own code; it also empties the buffers
    push_first_entries(seed_count, golden_count, seed_words, golden_words);
    @(negedge clk);
    sched_abort = 1'b1;
    repeat (4) @(negedge clk);
    read_session_state(prior);
    start_refused(RESP_REFUSED, "START under the abort line", prior);
    @(negedge clk);
    sched_abort = 1'b0;
    repeat (4) @(negedge clk);

    push_first_entries(seed_count, golden_count, seed_words, golden_words);
    read_session_state(prior);
    start_refused(RESP_SCAN_EN, "START against the launch rule after the abort line", prior);
    if (scan_errors != 0) report($sformatf("scan monitor: %0d deviations", scan_errors));
    scan_armed = 1'b0;

    // signature of the session that did not run
    void'(next_word());
    void'(next_word());
    $display("[%0d] session %0d refused with the scan enable code", cycle, session_index);
  endtask

  task automatic run_session();
    /*verilator no_inline_task*/
    int unsigned patterns, length, divider, settle, window, reseed, flags;
    int unsigned stuck_chain, stuck_flop, late_index, late_delay, timeout;
    int unsigned seed_count, golden_count, seeds_sent, goldens_sent;
    int unsigned exp_verdict, exp_failed, exp_overflow, exp_entries;
    int unsigned late_credit, start_cycle, budget, index;
    int unsigned drain_interval, last_drain, drained;
    logic [31:0] exp_fail[$];
    logic head_valid;
    logic [31:0] mask_words[$];
    logic [31:0] seed_words[$];
    logic [31:0] golden_words[$];
    logic [31:0] words[$];
    logic [63:0] exp_signature;
    logic [MaxReadLen-1:0][31:0] data;
    ep_cfg0_t cfg0;
    ep_cfg1_t cfg1;
    ep_cfg2_t cfg2;
    ep_ctrl_t ctrl;
    status_word_t final_status, polled;
    verdict_e expected_verdict;
    logic ended, seed_ready, golden_ready;
    chan_cpl_t cpl;
    ep_cfg0_t cfg0_other;
    logic mode_change_sent;
    int unsigned hold_cycles, abort_removes, hold_state, hold_start, hold_pulses;
    int unsigned windows, error_count;

    // session parameters
    if (next_word() != SessionMagic) abandon("case file out of step");
    patterns = next_word();
    length = next_word();
    divider = next_word();
    settle = next_word();
    window = next_word();
    reseed = next_word();
    flags = next_word();
    stuck_chain = next_word();
    stuck_flop = next_word();
    late_index = next_word();
    late_delay = next_word();
    timeout = next_word();
    drain_interval = next_word();
    for (int n = 0; n < StaticMaskWords; n++) mask_words.push_back(next_word());
    seed_count = next_word();
    for (int n = 0; n < 3 * seed_count; n++) seed_words.push_back(next_word());
    golden_count = next_word();
    for (int n = 0; n < 2 * golden_count; n++) golden_words.push_back(next_word());
    exp_verdict  = next_word();
    exp_failed   = next_word();
    exp_overflow = next_word();
    exp_entries  = next_word();
    for (int n = 0; n < 4 * exp_entries; n++) exp_fail.push_back(next_word());
    chain_table.delete();
    chain_expected.delete();
    hold_cycles = 0;
    abort_removes = 0;
    if (flags[FlagChain]) begin
      hold_cycles = next_word();
      abort_removes = next_word();
      windows = next_word();
      for (int w = 0; w < windows; w++) chain_table.push_back(next_vector());
      for (int n = 0; n < exp_entries; n++) chain_expected.push_back(next_vector());
    end
    scan_error_map.delete();
    if (flags[FlagScanErrors]) begin
      error_count = next_word();
      for (int n = 0; n < error_count; n++) begin
        int unsigned pulse, chain;
        pulse = next_word();
        chain = next_word();
        if (!scan_error_map.exists(pulse)) scan_error_map[pulse] = '0;
        scan_error_map[pulse][chain] = ~scan_error_map[pulse][chain];
      end
    end

    $display("[%0d] session %0d: P=%0d L=%0d D=%0d S=%0d W=%0d R=%0d flags=%0h", cycle,
             session_index, patterns, length, divider, settle, window, reseed, flags);

    // plant
    plant_chain_len = length;
    plant_stuck_en = flags[FlagStuck];
    plant_stuck_chain = stuck_chain;
    plant_stuck_flop = stuck_flop;
    plant_stuck_value = flags[FlagStuckValue];
    plant_stuck_capture_only = flags[FlagCaptureOnly];
    plant_xprone_en = flags[FlagXprone];
    for (int n = 0; n < StaticMaskWords; n++) plant_xprone_chains[32*n+:32] = mask_words[n];

    // configuration and mask
    cfg0 = '0;
    cfg0.reseed_interval = ReseedW'(reseed);
    cfg0.window_reset = flags[FlagWindowReset];
    cfg0.settle = SettleW'(settle);
    cfg0.divider_m1 = DividerW'(divider - 1);
    cfg0.chain_len_m1 = ChainLenW'(length - 1);
    cfg0.launch_shift = flags[FlagLaunchShift];
    cfg0.chain_capture = flags[FlagChain];
    cfg1 = '0;
    cfg1.window_len = WindowW'(window);
    cfg1.pattern_count = PatternW'(patterns);
    cfg2 = '0;
    cfg2.handshake_timeout = TimeoutW'(timeout);
    // A third seed finds the buffer full and is refused. The configuration
    // write below empties the buffers again.
    if (flags[FlagCodes]) begin
      for (int n = 0; n < 3; n++) begin
        words = {32'(n), 32'(n), 32'(n + 1)};
        send_request(OP_WRITE, EpSeedLo, 3, words, (n < 2) ? RESP_OK : RESP_OVERFLOW, index);
      end
    end

    // The two streams are not ordered, so the group setup waits for the
    // requests of the domain channel
    if (group_mode) wait_unicast_idle();
    words = {cfg0, cfg1, cfg2};
    session_write(EpCfg0, words);
    session_write(EpMaskBase, mask_words);

    if (flags[FlagScanEnRefused]) begin
      refused_session(cfg1, seed_count, golden_count, seed_words, golden_words);
      return;
    end

    seeds_sent = 0;
    goldens_sent = 0;
    seeds_used = 0;
    goldens_used = 0;
    late_credit = 0;
    session_tag = session_tag + 1;
    session_open = 1'b1;
    status_fresh = 1'b0;
    ended = 1'b0;
    session_chain = flags[FlagChain];
    chain_drained = 0;
    chain_flagged = 0;
    chain_hint = 1'b0;
    status_fail_count = 0;
    hold_state = HoldArmed;
    chain_wait_errors = 0;
    scan_error_pulses = 0;
    scan_error_armed = flags[FlagScanErrors];

    // scan monitor
    mon_patterns = patterns;
    mon_length = length;
    mon_divider = divider;
    mon_settle = settle;
    mon_exact = flags[FlagExactTiming];
    mon_los = flags[FlagLaunchShift];
    mon_reseed = reseed;
    mon_pulses = 0;
    mon_captures = 0;
    mon_phase_start.delete();
    mon_interval_min = '1;
    mon_interval_max = 0;
    mon_late_armed = flags[FlagLateSeed];
    mon_aborted = 1'b0;
    mon_late_phase = late_index * reseed;
    mon_late_sent = 0;
    mon_late_seen = 1'b0;

    // first seeds and goldens, then START
    for (int pass = 0; pass < 2; pass++) begin
      if (seeds_sent < seed_count && !(flags[FlagLateSeed] && seeds_sent == late_index)) begin
        session_write(EpSeedLo, seed_words[3*seeds_sent:3*seeds_sent+2]);
        seeds_sent++;
      end
      if (goldens_sent < golden_count && !(flags[FlagLateGolden] && goldens_sent == late_index)) begin
        session_write(EpGoldenLo, golden_words[2*goldens_sent:2*goldens_sent+1]);
        goldens_sent++;
      end
    end
    mon_armed = 1'b1;
    scan_armed = 1'b1;
    outside_check = 1'b0;
    scan_hold_armed = flags[FlagScanInHold];
    scan_hold_taken = 1'b0;
    scan_hold_cycles = 0;
    scan_hold_errors = 0;
    abort_part = flags[FlagAbortPart] ? late_index : 0;
    abort_phase = late_delay;
    abort_part_cycle = 0;
    ctrl = '0;
    ctrl.tag = session_tag;
    ctrl.start = 1'b1;
    words = {ctrl};
    iso_ack_hold = flags[FlagIsoHold];
    session_write(EpCtrl, words);
    end_watch = 1'b1;
    if (group_mode) group_go();
    if (flags[FlagIsoHold]) expect_start_fields();

    // The configuration is locked while the session is active
    if (flags[FlagCodes]) begin
      words = {cfg0};
      send_request(OP_WRITE, EpCfg0, 1, words, RESP_BUSY, index);
    end
    if (flags[FlagCodes] && flags[FlagChain]) begin
      cfg0_other = cfg0;
      cfg0_other.chain_capture = 1'b0;
      words = {cfg0_other};
      send_request(OP_WRITE, EpCfg0, 1, words, RESP_BUSY, index);
    end

    // A change of the launch mode is refused in the isolation and in the run
    mode_change_sent = 1'b0;
    if (flags[FlagModeChange]) begin
      cfg0_other = cfg0;
      cfg0_other.launch_shift = !cfg0.launch_shift;
      words = {cfg0_other};
      send_request(OP_WRITE, EpCfg0, 1, words, RESP_BUSY, index);
    end
    start_cycle = cycle;
    last_status_cycle = cycle;
    last_drain = cycle;
    drained = 0;
    budget = 20000 + 3 * (patterns + 1) * pattern_time() +
        ((flags[FlagAbort] || flags[FlagAbortPart]) ? 0 : late_delay);
    abort_ack_delay = late_delay;
    abort_ack_cycles = 0;
    abort_after_ack = flags[FlagAbort] && flags[FlagAbortAfterAck];

    // keep the buffers full until the session ends
    while (!ended) begin
      @(negedge clk);
      if (status_fresh) begin
        status_fresh = 1'b0;
        take_status(latest_status, ended, final_status);
      end
      if (ended) break;
      if (seeds_used > seeds_sent) report("more seeds used than sent");
      if (goldens_used > goldens_sent) report("more goldens used than sent");

      seed_ready = seeds_sent < seed_count && seeds_sent - seeds_used < SeedBufDepth;
      if (seed_ready && flags[FlagLateSeed] && seeds_sent == late_index) begin
        if (late_credit == 0) late_credit = cycle;
        if (cycle < late_credit + late_delay) seed_ready = 1'b0;
        else mon_late_sent = cycle;
      end
      golden_ready = goldens_sent < golden_count && goldens_sent - goldens_used < GoldenBufDepth;
      if (golden_ready && flags[FlagLateGolden] && goldens_sent == late_index) begin
        if (late_credit == 0) late_credit = cycle;
        if (cycle < late_credit + late_delay) golden_ready = 1'b0;
      end
      if (seed_ready && golden_ready) begin
        words = {
          seed_words[3*seeds_sent:3*seeds_sent+2], golden_words[2*goldens_sent:2*goldens_sent+1]
        };
        session_write(EpSeedLo, words);
        seeds_sent++;
        goldens_sent++;
      end else if (seed_ready) begin
        session_write(EpSeedLo, seed_words[3*seeds_sent:3*seeds_sent+2]);
        seeds_sent++;
      end else if (golden_ready) begin
        session_write(EpGoldenLo, golden_words[2*goldens_sent:2*goldens_sent+1]);
        goldens_sent++;
      end

      if (flags[FlagModeChange] && !mode_change_sent && mon_pulses > (patterns + 1) * length / 2)
      begin
        mode_change_sent = 1'b1;
        words = {cfg0_other};
        send_request(OP_WRITE, EpCfg0, 1, words, RESP_BUSY, index);
        $display("[%0d] mode change written at shift pulse %0d", cycle, mon_pulses);
      end

      if (flags[FlagAbort] && !flags[FlagAbortAfterAck] && !flags[FlagAbortPart] && !sched_abort &&
          mon_pulses >= late_delay) begin
        sched_abort = 1'b1;
        mon_abort_cycle = cycle;
        mon_aborted = 1'b1;
        $display("[%0d] abort raised at shift pulse %0d", cycle, mon_pulses);
      end

      // The bench withholds the removes until the chain buffer is full and
      // the sequencer waits, then drains or aborts
      if (flags[FlagChainHold]) begin
        case (hold_state)
          HoldArmed: begin
            if (status_fail_count >= ChainBufDepth) begin
              hold_state = HoldSettle;
              hold_start = cycle;
            end
          end
          HoldSettle: begin
            if (cycle - hold_start >= (2 * window + 1) * pattern_time() + 200) begin
              chain_hold_check(exp_fail, exp_entries);
              hold_state = HoldWait;
              hold_start = cycle;
              hold_pulses = mon_pulses;
              chain_wait_watch = 1'b1;
            end
          end
          HoldWait: begin
            if (cycle - hold_start >= hold_cycles) begin
              chain_wait_watch = 1'b0;
              if (mon_pulses != hold_pulses || chain_wait_errors != 0)
                report($sformatf("sequencer left the chain buffer wait: %0d pulses, %0d cycles %s",
                                 mon_pulses - hold_pulses, chain_wait_errors,
                                 "with a clock enable high or scan enable low"));
              hold_state = HoldDone;
              $display("[%0d] chain buffer wait held for %0d cycles at shift pulse %0d", cycle,
                       cycle - hold_start, mon_pulses);
              if (flags[FlagAbort] && !sched_abort) begin
                sched_abort = 1'b1;
                mon_abort_cycle = cycle;
                mon_aborted = 1'b1;
                $display("[%0d] abort raised while the chain buffer is full", cycle);
              end
            end
          end
          default: ;
        endcase
      end
      if (flags[FlagChain] && chain_hint && !sched_abort &&
          (!flags[FlagChainHold] || hold_state == HoldDone)) begin
        drain_chain_entry(exp_fail, exp_entries, 1'b1, head_valid);
        if (!head_valid) chain_hint = 1'b0;
      end

      if (flags[FlagDrainLive] && cycle - last_drain >= drain_interval) begin
        last_drain = cycle;
        drain_entry(exp_fail, exp_entries, drained, head_valid);
      end

      if (cycle - last_status_cycle > StatusPoll) begin
        last_status_cycle = cycle;
        read_words(EpStatus, 1, data);
        polled = data[0];
        if (polled.tag == session_tag) take_status(polled, ended, final_status);
      end
      if (cycle - start_cycle > budget)
        abandon($sformatf("session did not end in %0d cycles", budget));
      if (group_cut != 0 && mon_pulses >= group_cut) begin
        group_cut = 0;
        cut_session();
        return;
      end
    end
    while (end_due) @(negedge clk);
    abort_after_ack = 1'b0;
    mon_armed = 1'b0;
    session_open = 1'b0;
    scan_error_armed = 1'b0;
    chain_wait_watch = 1'b0;
    if (flags[FlagChainHold] && hold_state != HoldDone)
      report($sformatf("session ended before the chain buffer wait was held (step %0d)",
                       hold_state));

    // verdict and counts
    expected_verdict = verdict_e'(exp_verdict);
    if (final_status.verdict != expected_verdict)
      report($sformatf(
             "verdict %s, expected %s", final_status.verdict.name(), expected_verdict.name()));
    if (!final_status.in_function) report("ENDED without the domain back in function");

    check_scan_monitor(flags, patterns, length, seed_count);

    // an aborted session only has to return the domain, and the line falls once all is idle
    if (flags[FlagAbort]) begin
      if (!sched_abort) report("session ended before the abort was raised");
      start_cycle = cycle;
      while (!(ep_idle && host_idle[0] && (!group_mode || group_idle()))) begin
        @(negedge clk);
        if (cycle - start_cycle > 20000) abandon("no idle after the abort");
      end
      sched_abort = 1'b0;
      void'(next_word());
      void'(next_word());
      repeat (4) @(negedge clk);
      if (dom_iso_req) report("domain still isolated after the abort");
      outside_check = 1'b1;
      if (flags[FlagChain])
        chain_after_abort(exp_fail, exp_entries, abort_removes, flags[FlagChainHold]);
      if (flags[FlagScanInHold]) scan_in_hold_check(late_delay / length);
      session_chain = 1'b0;
      $display("[%0d] session %0d ended: verdict %s after abort", cycle, session_index,
               final_status.verdict.name());
      return;
    end
    if (flags[FlagChain]) begin
      head_valid = 1'b1;
      while (head_valid) drain_chain_entry(exp_fail, exp_entries, 1'b1, head_valid);
      if (chain_drained != exp_entries)
        report($sformatf("drained %0d chain entries, expected %0d", chain_drained, exp_entries));
      if (final_status.fail_overflow) report("fail overflow in a chain capture session");
      expect_chain_zero("fail FIFO empty");
      expect_chain_count(0, "fail FIFO empty");
      $display("CHAIN_VECTORS %s P=%0d L=%0d D=%0d S=%0d W=%0d reset=%0d windows=%0d vectors=%0d %s",
               mon_los ? "LOS" : "LOC", patterns, length, divider, settle, window,
               flags[FlagWindowReset], exp_failed, chain_drained,
               $sformatf("flagged=%0d", chain_flagged));
      exp_entries = 0;
    end else if (flags[FlagDrainLive]) begin
      head_valid = 1'b1;
      while (head_valid) drain_entry(exp_fail, exp_entries, drained, head_valid);
      if (final_status.fail_overflow != exp_overflow[0])
        report($sformatf(
               "drained log: overflow %0d, expected %0d", final_status.fail_overflow, exp_overflow
               ));
      if (!exp_overflow[0] && drained != exp_entries)
        report($sformatf("drained %0d fail entries, expected %0d", drained, exp_entries));
      if (exp_overflow[0] && (drained < FailFifoDepth || drained >= exp_entries))
        report($sformatf(
               "drained %0d fail entries of %0d failing windows with overflow", drained, exp_entries
               ));
      $display("[%0d] session %0d: %0d fail entries drained while running, overflow %0d", cycle,
               session_index, drained, final_status.fail_overflow);
      exp_entries = 0;
    end else if (final_status.fail_overflow != exp_overflow[0])
      report($sformatf("fail overflow %0d, expected %0d", final_status.fail_overflow, exp_overflow
             ));
    if (!flags[FlagDrainLive] && !flags[FlagChain] && final_status.fail_count != exp_entries)
      report($sformatf("fail count %0d, expected %0d", final_status.fail_count, exp_entries));
    if (final_status.windows_failed_low != 4'(exp_failed))
      report(
          $sformatf(
          "windows failed (low) %0d, expected %0d", final_status.windows_failed_low, exp_failed % 16
          ));
    if (seeds_used != seed_count)
      report($sformatf("seeds used %0d, expected %0d", seeds_used, seed_count));
    if (goldens_used != golden_count)
      report($sformatf("goldens used %0d, expected %0d", goldens_used, golden_count));
    if (mon_pulses != (patterns + 1) * length)
      report($sformatf("%0d shift pulses, expected %0d", mon_pulses, (patterns + 1) * length));
    if (mon_late_armed && !mon_late_seen) report("late seed pattern never started");
    if (flags[FlagLateGolden] && mon_interval_max <= pattern_time())
      report("late golden did not stall any pattern");

    read_words(EpCounts0, 2, data);
    if (data[0] != {16'(golden_count), 16'(seed_count)})
      report($sformatf("EP_COUNTS0 %08h, expected %04h%04h", data[0], golden_count, seed_count));
    if (data[1] != {16'(exp_failed), 16'(patterns)})
      report($sformatf("EP_COUNTS1 %08h, expected %04h%04h", data[1], exp_failed, patterns));

    // fail FIFO, oldest first
    for (int n = 0; n < exp_entries; n++) begin
      logic [31:0] exp_window, exp_last, exp_lo, exp_hi;
      exp_window = exp_fail[4*n];
      exp_last = exp_fail[4*n+1];
      exp_lo = exp_fail[4*n+2];
      exp_hi = exp_fail[4*n+3];
      if (flags[FlagKeepFails] && n > 0) continue;
      read_words(EpFailHead, 4, data);
      if (!data[0][31]) begin
        report($sformatf("fail entry %0d missing", n));
      end else begin
        if (data[0][23:16] != 8'(n))
          report($sformatf("fail entry %0d has index %0d", n, data[0][23:16]));
        if (data[0][15:0] != exp_window[15:0] || data[1][15:0] != exp_last[15:0]
            || data[2] != exp_lo || data[3] != exp_hi)
          report($sformatf(
                 "fail entry %0d: window %0d pattern %0d sig %08h%08h, expected %0d %0d %08h%08h",
                 n,
                 data[0][15:0],
                 data[1][15:0],
                 data[3],
                 data[2],
                 exp_window,
                 exp_last,
                 exp_hi,
                 exp_lo
                 ));
        if (data[0][30] != exp_overflow[0]) report($sformatf("fail entry %0d overflow flag", n));
        if (data[0][HeadChainBit]) report($sformatf("fail entry %0d has the chain flag", n));
        if (flags[FlagChainZero]) expect_chain_zero($sformatf("fail entry %0d, capture off", n));
      end
      if (!flags[FlagKeepFails]) begin
        words = {32'(n)};
        write_words(EpFailRemove, words);
      end
    end
    if (!flags[FlagKeepFails]) begin
      read_words(EpFailHead, 4, data);
      if (data[0][31]) report("fail FIFO holds more entries than expected");
    end
    if (flags[FlagChainZero]) begin
      expect_chain_zero("fail FIFO empty, capture off");
      expect_chain_count(0, "capture off");
    end
    session_chain = 1'b0;

    exp_signature[31:0]  = next_word();
    exp_signature[63:32] = next_word();
    read_words(EpSignature, 2, data);
    if ({data[1], data[0]} != exp_signature)
      report($sformatf("signature %08h%08h, expected %016h", data[1], data[0], exp_signature));

    if (flags[FlagCodes] && flags[FlagChain]) begin
      read_words(EpCfg0, 1, data);
      if (data[0] != cfg0) report($sformatf("EP_CFG0 %08h after the refused write, expected %08h",
                                            data[0], cfg0));
    end
    if (flags[FlagModeChange]) begin
      read_words(EpCfg0, 1, data);
      if (data[0] != cfg0) report($sformatf("EP_CFG0 %08h after the mode changes, expected %08h",
                                            data[0], cfg0));
      if (!mode_change_sent) report("no mode change was written in the run");
    end

    // wait for every completion
    if (group_mode) wait_group_idle();
    index = req_issued;
    if (index > 0) wait_completion(index - 1, cpl);
    repeat (4) @(negedge clk);
    if (!ep_idle) report("endpoint not idle after the session");
    if (!host_idle[0]) report("host not idle after the last completion");
    if (dom_iso_req) report("domain still isolated after the session");
    outside_check = 1'b1;

    if (mon_phase_start.size() > 1)
      $display(
          "PATTERN_TIME %s L=%0d D=%0d S=%0d expected=%0d min=%0d max=%0d exact=%0d",
          mon_los ? "LOS" : "LOC",
          length,
          divider,
          settle,
          pattern_time(),
          mon_interval_min,
          mon_interval_max,
          mon_exact
      );
    $display("[%0d] session %0d ended: verdict %s, %0d windows failed", cycle, session_index,
             final_status.verdict.name(), exp_failed);
  endtask

  // ==========================================================================
  // Memory and repair sessions
  // ==========================================================================

  localparam int unsigned MemEndBudget = 200000;
  localparam int unsigned MemAbortLatency = 4;
  localparam int unsigned UpdateDelay = 3;

  typedef struct {
    int unsigned memory;
    int unsigned background;
    int unsigned element;
    int unsigned operation;
    int unsigned address;
    logic [MemDataW-1:0] fail_bits;
  } mem_fail_t;

  typedef struct {
    int unsigned memory;
    int unsigned address;
    logic write;
    logic [MemDataW-1:0] data;
  } mem_op_t;

  mem_setup_t  mem_setup;
  mem_op_t     mem_ops_expected[$];
  logic        mem_ops_check;
  int unsigned mem_ops_seen;
  int unsigned mem_op_last_cycle;
  int unsigned mem_op_gaps;
  logic [MemIdxW-1:0] mem_op_last_sel;
  int unsigned mem_test_cycles;
  int unsigned mem_test_runs;
  logic        mem_test_prev;
  int unsigned rep_shift_cycles;
  int unsigned rep_last_shift;
  int unsigned rep_update_cycle;
  int unsigned rep_updates;
  logic        mem_abort_watch;
  int unsigned mem_abort_cycle;
  logic        bench_ready;

  initial begin
    bench_ready = 1'b0;
    mem_ops_check = 1'b0;
    mem_ops_seen = 0;
    mem_op_last_cycle = 0;
    mem_op_gaps = 0;
    mem_setup = '0;
    mem_test_cycles = 0;
    mem_test_runs = 0;
    mem_test_prev = 1'b0;
    rep_shift_cycles = 0;
    rep_last_shift = 0;
    rep_update_cycle = 0;
    rep_updates = 0;
    mem_abort_watch = 1'b0;
    mem_abort_cycle = 0;
  end

  // Memory bus and chain monitor, from the end of the first reset
  always @(posedge clk) begin
    if (!bench_ready) begin
    end else if (dom_mem_test_en) begin
      mem_test_cycles++;
      if (!mem_test_prev) mem_test_runs++;
      if (!(dom_iso_req && dom_iso_ack)) report("memory test enable on a domain not isolated");
      if (dom_rst_req) report("memory test enable during the domain reset");
      if (dom_mem_we && dom_mem_re) report("write and read enable in one cycle");
      // Operations in the order of the specification, one per cycle within a memory
      if (mem_ops_check && (dom_mem_we || dom_mem_re)) begin
        if (mem_ops_expected.size() == 0) begin
          report("memory operation beyond the expected run");
        end else begin
          mem_op_t op;
          op = mem_ops_expected.pop_front();
          if (dom_mem_sel != MemIdxW'(op.memory) || dom_mem_addr != MemAddrW'(op.address) ||
              dom_mem_we != op.write || (op.write && dom_mem_wdata != op.data))
            report($sformatf(
                   "operation %0d: mem %0d addr %0d we %0d data %016h, expected %0d %0d %0d %016h",
                   mem_ops_seen, dom_mem_sel, dom_mem_addr, dom_mem_we, dom_mem_wdata,
                   op.memory, op.address, op.write, op.data));
          if (mem_ops_seen > 0 && mem_op_last_sel == dom_mem_sel &&
              cycle != mem_op_last_cycle + 1)
            mem_op_gaps++;
          mem_ops_seen++;
          mem_op_last_cycle = cycle;
          mem_op_last_sel = dom_mem_sel;
        end
      end
      if (mem_abort_watch && cycle > mem_abort_cycle + MemAbortLatency)
        report($sformatf("memory test enable %0d cycles after the abort", cycle - mem_abort_cycle));
    end else if (dom_mem_we || dom_mem_re) begin
      report("memory enable without test enable");
    end
    mem_test_prev = dom_mem_test_en;
    if (bench_ready && dom_rep_shift) begin
      rep_shift_cycles++;
      rep_last_shift = cycle;
      if (!(dom_iso_req && dom_iso_ack)) report("repair chain shifted on a domain not isolated");
    end
    if (bench_ready && dom_rep_update) begin
      rep_updates++;
      rep_update_cycle = cycle;
    end
  end

  // Background word of the specification, zero at and above the width
  function automatic logic [MemDataW-1:0] background_word(input int unsigned background,
                                                         input int unsigned address,
                                                         input int unsigned col_bits,
                                                         input int unsigned width);
    logic [MemDataW-1:0] word;
    int unsigned row, column;
    row = address >> col_bits;
    column = address % (1 << col_bits);
    word = '0;
    for (int j = 0; j < width; j++) begin
      case (background)
        0: word[j] = 1'b0;
        1: word[j] = 1'((row + column + j) % 2);
        2: word[j] = 1'(row % 2);
        default: word[j] = 1'((column + j) % 2);
      endcase
    end
    return word;
  endfunction

  // Failing reads of the whole run, in read order, for the memory model's
  // stuck cell. Cells are taken as written before they are read.
  task automatic expected_mem_fails(input logic [NumMemories-1:0] mem_enable,
                                    input logic [NumBackgrounds-1:0] bg_enable,
                                    output mem_fail_t fails[$], output int unsigned cycles);
    /*verilator no_inline_task*/
    logic [MemDataW-1:0] shadow[int unsigned];
    fails.delete();
    mem_ops_expected.delete();
    cycles = 0;
    for (int m = 0; m < NumMemories; m++) begin
      mem_cfg_t cfg;
      int unsigned words, width, ops_total, backgrounds;
      logic [MemDataW-1:0] width_mask;
      if (!mem_enable[m]) continue;
      cfg = mem_setup.mems[m];
      words = cfg.words_m1 + 1;
      width = cfg.width_m1 + 1;
      width_mask = (width == MemDataW) ? '1 : (MemDataW'(1) << width) - 1;
      ops_total = 0;
      for (int e = 0; e <= mem_setup.elem_count_m1; e++)
        ops_total += mem_setup.elements[e].op_count_m1 + 1;
      backgrounds = $countones(bg_enable);
      cycles += backgrounds * ops_total * words + cfg.read_latency_m1 + 1 + 3;
      shadow.delete();
      for (int b = 0; b < NumBackgrounds; b++) begin
        if (!bg_enable[b]) continue;
        for (int e = 0; e <= mem_setup.elem_count_m1; e++) begin
          march_elem_t elem;
          elem = mem_setup.elements[e];
          for (int i = 0; i < words; i++) begin
            int unsigned address;
            address = elem.down ? words - 1 - i : i;
            for (int o = 0; o <= elem.op_count_m1; o++) begin
              logic [MemDataW-1:0] value, actual;
              value = background_word(b, address, cfg.col_bits, width);
              if (elem.ops[o].invert) value = ~value & width_mask;
              mem_ops_expected.push_back('{m, address, elem.ops[o].write, value});
              if (elem.ops[o].write) begin
                shadow[address] = value;
              end else begin
                actual = shadow.exists(address) ? shadow[address] : '0;
                if (mem_stuck_en && m == mem_stuck_memory && address == mem_stuck_address)
                  actual[mem_stuck_bit] = mem_stuck_value;
                if (((actual ^ value) & width_mask) != '0)
                  fails.push_back('{m, b, e, o, address, (actual ^ value) & width_mask});
              end
            end
          end
        end
      end
    end
  endtask

  // March C-: up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)
  task automatic set_march_c_minus();
    /*verilator no_inline_task*/
    march_elem_t elements[6];
    for (int e = 0; e < 6; e++) elements[e] = '0;
    elements[0].ops[0] = '{write: 1'b1, invert: 1'b0};
    elements[1].op_count_m1 = 3'd1;
    elements[1].ops[0] = '{write: 1'b0, invert: 1'b0};
    elements[1].ops[1] = '{write: 1'b1, invert: 1'b1};
    elements[2].op_count_m1 = 3'd1;
    elements[2].ops[0] = '{write: 1'b0, invert: 1'b1};
    elements[2].ops[1] = '{write: 1'b1, invert: 1'b0};
    elements[3] = elements[1];
    elements[3].down = 1'b1;
    elements[4] = elements[2];
    elements[4].down = 1'b1;
    elements[5].ops[0] = '{write: 1'b0, invert: 1'b0};
    mem_setup.elements = '0;
    for (int e = 0; e < 6; e++) mem_setup.elements[e] = elements[e];
    mem_setup.elem_count_m1 = 3'd5;
  endtask

  task automatic set_memory(input int unsigned memory, input int unsigned words,
                            input int unsigned width, input int unsigned col_bits,
                            input int unsigned latency);
    /*verilator no_inline_task*/
    mem_setup.mems[memory] = '0;
    mem_setup.mems[memory].words_m1 = MemAddrW'(words - 1);
    mem_setup.mems[memory].width_m1 = MemWidthW'(width - 1);
    mem_setup.mems[memory].col_bits = ColBitsW'(col_bits);
    mem_setup.mems[memory].read_latency_m1 = ReadLatW'(latency - 1);
    mem_read_latency[memory] = latency;
  endtask

  task automatic write_setup(input resp_code_e expect_code);
    /*verilator no_inline_task*/
    logic [31:0] words[$];
    int unsigned index;
    for (int n = 0; n < SetupWords; n++) words.push_back(mem_setup[32*n+:32]);
    if (group_mode && expect_code == RESP_OK) begin
      wait_unicast_idle();
      group_write(EpMemSetupBase, words);
      return;
    end
    send_request(OP_WRITE, EpMemSetupBase, SetupWords, words, expect_code, index);
  endtask

  task automatic send_start(input sess_kind_e kind, input logic [NumMemories-1:0] mem_enable,
                            input logic [NumBackgrounds-1:0] bg_enable,
                            input resp_code_e expect_code);
    /*verilator no_inline_task*/
    ep_ctrl_t ctrl;
    logic [31:0] words[$];
    int unsigned index;
    chan_cpl_t cpl;
    ctrl = '0;
    ctrl.start = 1'b1;
    ctrl.kind = kind;
    ctrl.tag = (expect_code == RESP_OK) ? session_tag + 1 : session_tag;
    ctrl.mem_enable = mem_enable;
    ctrl.bg_enable = bg_enable;
    words = {ctrl};
    if (expect_code == RESP_OK) begin
      session_tag = session_tag + 1;
      session_open = 1'b1;
      status_fresh = 1'b0;
    end
    if (group_mode && expect_code == RESP_OK) begin
      group_write(EpCtrl, words);
      end_watch = 1'b1;
      group_go();
      return;
    end
    send_request(OP_WRITE, EpCtrl, 1, words, expect_code, index);
    if (expect_code == RESP_OK) end_watch = 1'b1;
    wait_completion(index, cpl);
  endtask

  // Waits for ENDED from STATUS or a poll and returns the final word
  task automatic wait_ended(output status_word_t final_status);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t polled;
    int unsigned start;
    logic ended;
    ended = 1'b0;
    start = cycle;
    last_status_cycle = cycle;
    while (!ended) begin
      @(negedge clk);
      if (status_fresh) begin
        status_fresh = 1'b0;
        if (latest_status.state != SESS_ENDED && latest_status.verdict != VERDICT_NONE)
          report("verdict shown before ENDED");
        if (latest_status.state == SESS_ENDED) begin
          ended = 1'b1;
          final_status = latest_status;
        end
      end
      if (!ended && cycle - last_status_cycle > StatusPoll) begin
        last_status_cycle = cycle;
        read_words(EpStatus, 1, data);
        polled = data[0];
        if (polled.tag == session_tag && polled.state == SESS_ENDED) begin
          ended = 1'b1;
          final_status = polled;
        end
      end
      if (cycle - start > MemEndBudget) abandon("memory or repair session did not end");
    end
    while (end_due) @(negedge clk);
    session_open = 1'b0;
    if (!final_status.in_function) report("ENDED without the domain back in function");
  endtask

  task automatic finish_session();
    /*verilator no_inline_task*/
    int unsigned index;
    chan_cpl_t cpl;
    index = req_issued;
    if (index > 0) wait_completion(index - 1, cpl);
    repeat (4) @(negedge clk);
    if (!ep_idle) report("endpoint not idle after the session");
    if (dom_iso_req) report("domain still isolated after the session");
  endtask

  // Runs one memory session and checks it against the expected fails
  task automatic mem_session(input logic [NumMemories-1:0] mem_enable,
                             input logic [NumBackgrounds-1:0] bg_enable);
    /*verilator no_inline_task*/
    mem_fail_t fails[$];
    int unsigned exp_cycles, logged;
    logic [NumMemories-1:0] exp_flags;
    status_word_t final_status;
    logic [MaxReadLen-1:0][31:0] data;
    logic [31:0] words[$];
    verdict_e exp_verdict;

    expected_mem_fails(mem_enable, bg_enable, fails, exp_cycles);
    exp_flags = '0;
    foreach (fails[n]) exp_flags[fails[n].memory] = 1'b1;
    exp_verdict = (exp_flags != '0) ? VERDICT_FAIL : VERDICT_PASS;
    logged = (fails.size() > MemFailFifoDepth) ? MemFailFifoDepth : fails.size();

    write_setup(RESP_OK);
    mem_test_cycles = 0;
    mem_test_runs = 0;
    mem_ops_seen = 0;
    mem_op_gaps = 0;
    mem_ops_check = 1'b1;
    send_start(KIND_MEMORY, mem_enable, bg_enable, RESP_OK);
    read_words(EpCtrl, 1, data);
    if (data[0] != {4'h0, bg_enable, mem_enable, session_tag, 8'(KIND_MEMORY) << 1})
      report($sformatf("EP_CTRL reads %08h after the START", data[0]));

    // The setup is locked while the session runs
    write_setup(RESP_BUSY);
    words = {32'h0};
    write_words_code(EpRepairLen, words, RESP_BUSY);
    send_start(KIND_MEMORY, mem_enable, bg_enable, RESP_BUSY);

    wait_ended(final_status);
    $display("[%0d] memory session: verdict %s, %0d test cycles, %0d failing reads expected",
             cycle, final_status.verdict.name(), mem_test_cycles, fails.size());

    if (final_status.verdict != exp_verdict)
      report($sformatf("verdict %s, expected %s", final_status.verdict.name(), exp_verdict.name()));
    mem_ops_check = 1'b0;
    if (mem_ops_expected.size() != 0)
      report($sformatf("%0d memory operations missing", mem_ops_expected.size()));
    if (mem_op_gaps != 0) report($sformatf("%0d idle cycles between operations", mem_op_gaps));
    if (mem_test_runs != 1) report($sformatf("%0d runs of test enable", mem_test_runs));
    if (mem_test_cycles != exp_cycles)
      report($sformatf("test enable high %0d cycles, expected %0d", mem_test_cycles, exp_cycles));
    if ({final_status.goldens_used_low, final_status.seeds_used_low} != exp_flags)
      report($sformatf("status flags %02h, expected %02h",
                       {final_status.goldens_used_low, final_status.seeds_used_low}, exp_flags));
    if (final_status.windows_failed_low != '0) report("windows failed shown in a memory session");
    if (final_status.fail_count != FailCountW'(logged))
      report($sformatf("fail count %0d, expected %0d", final_status.fail_count, logged));
    if (final_status.fail_overflow != (fails.size() > MemFailFifoDepth))
      report("fail overflow differs");

    read_words(EpMemResult, 1, data);
    if (data[0] != {24'(fails.size()), exp_flags})
      report($sformatf("EP_MEM_RESULT %08h, expected %06h%02h", data[0], fails.size(), exp_flags));

    // Memory fail entries, oldest first, with the kind bit set
    for (int n = 0; n < logged; n++) begin
      read_words(EpFailHead, 4, data);
      if (!data[0][31]) begin
        report($sformatf("memory fail entry %0d missing", n));
        break;
      end
      if (!data[0][29]) report($sformatf("fail entry %0d without the memory kind", n));
      if (data[0][HeadChainBit]) report($sformatf("memory fail entry %0d has the chain flag", n));
      if (data[0][23:16] != 8'(n)) report($sformatf("fail entry %0d has index %0d", n, data[0][23:16]));
      if (data[0][30] != (fails.size() > MemFailFifoDepth)) report("fail entry overflow flag");
      if (data[1][19:16] != 4'(logged - n)) report($sformatf("fail entry %0d count %0d", n, data[1][19:16]));
      if (data[0][15:0] != 16'(fails[n].address) || data[1][2:0] != 3'(fails[n].memory)
          || data[1][5:4] != 2'(fails[n].background) || data[1][10:8] != 3'(fails[n].element)
          || data[1][14:12] != 3'(fails[n].operation) || {data[3], data[2]} != fails[n].fail_bits)
        report($sformatf(
               "fail entry %0d: mem %0d bg %0d elem %0d op %0d addr %0d bits %08h%08h, expected %0d %0d %0d %0d %0d %016h",
               n, data[1][2:0], data[1][5:4], data[1][10:8], data[1][14:12], data[0][15:0],
               data[3], data[2], fails[n].memory, fails[n].background, fails[n].element,
               fails[n].operation, fails[n].address, fails[n].fail_bits));
      words = {32'(n)};
      write_words(EpFailRemove, words);
    end
    read_words(EpFailHead, 4, data);
    if (data[0][31]) report("memory fail FIFO holds more entries than expected");
    finish_session();
  endtask

  task automatic write_words_code(input logic [RegAddrW-1:0] addr, input logic [31:0] words[$],
                                  input resp_code_e expect_code);
    /*verilator no_inline_task*/
    int unsigned index;
    send_request(OP_WRITE, addr, words.size(), words, expect_code, index);
  endtask

  // Chain as the specification describes it, to find the first bit that
  // reads back wrong. Image bit k enters in shift cycle k of each pass, which
  // leaves image bit i in stage i after the first pass and shows image bit k
  // at the serial output in shift cycle k of the second.
  function automatic int first_mismatch(input logic [RepairLenMax-1:0] image,
                                        input int unsigned n,
                                        input logic [RepairLenMax-1:0] start_stages);
    logic [RepairLenMax-1:0] stages;
    stages = start_stages;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < n; k++) begin
        if (pass == 1 && stages[0] != image[k]) return k;
        for (int i = 0; i < chain_len; i++) begin
          if (i == chain_len - 1) stages[i] = image[k];
          else stages[i] = stages[i+1];
          if (chain_break_en && i == chain_break_stage) stages[i] = 1'b0;
        end
      end
    end
    return -1;
  endfunction

  task automatic repair_session(input logic [RepairLenMax-1:0] image, input int unsigned n);
    /*verilator no_inline_task*/
    logic [31:0] words[$];
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t final_status;
    int mismatch;
    logic done_before;
    int unsigned updates_before;

    mismatch = first_mismatch(image, n, u_chain.shift_q);
    done_before = dom_repair_done;
    for (int w = 0; w < ImageWords; w++) words.push_back(image[32*w+:32]);
    write_words(EpRepairImageBase, words);
    words = {32'(n - 1)};
    write_words(EpRepairLen, words);
    rep_shift_cycles = 0;
    updates_before = rep_updates;
    send_start(KIND_REPAIR, '0, '0, RESP_OK);
    words = {32'h0};
    write_words_code(EpRepairImageBase, words, RESP_BUSY);
    wait_ended(final_status);
    $display("[%0d] repair session: verdict %s, %0d shift cycles, first mismatch %0d", cycle,
             final_status.verdict.name(), rep_shift_cycles, mismatch);

    if (rep_shift_cycles != 2 * n)
      report($sformatf("%0d shift cycles, expected %0d", rep_shift_cycles, 2 * n));
    if ({final_status.windows_failed_low, final_status.goldens_used_low,
         final_status.seeds_used_low, final_status.fail_count} != '0)
      report("count fields set in a repair session");
    read_words(EpRepairResult, 1, data);
    if (mismatch < 0) begin
      if (final_status.verdict != VERDICT_PASS)
        report($sformatf("verdict %s, expected PASS", final_status.verdict.name()));
      if (rep_updates != updates_before + 1) report("no single update strobe");
      else if (rep_update_cycle != rep_last_shift + UpdateDelay)
        report($sformatf("update %0d cycles after the last shift", rep_update_cycle - rep_last_shift));
      for (int i = 0; i < n; i++)
        if (u_chain.update_q[i] != image[i]) begin
          report($sformatf("chain update stage %0d differs from the image", i));
          break;
        end
      if (!dom_repair_done) report("repair done low after a passing repair");
      if (data[0] != 32'h1) report($sformatf("EP_REPAIR_RESULT %08h, expected 00000001", data[0]));
    end else begin
      if (final_status.verdict != VERDICT_FAIL)
        report($sformatf("verdict %s, expected FAIL", final_status.verdict.name()));
      if (rep_updates != updates_before) report("update strobe on a failing repair");
      if (dom_repair_done != done_before) report("repair done changed by a failing repair");
      if (data[0] != {7'h0, 9'(mismatch), 16'h2})
        report($sformatf("EP_REPAIR_RESULT %08h, expected first mismatch %0d", data[0], mismatch));
    end
    finish_session();
  endtask

  // ==========================================================================
  // Memory and repair cases
  // ==========================================================================

  task automatic mem_case();
    /*verilator no_inline_task*/
    logic [RepairLenMax-1:0] image;
    logic [31:0] words[$];
    status_word_t final_status;
    outside_check = 1'b1;
    mem_setup = '0;
    set_march_c_minus();
    set_memory(0, 32, 16, 2, 1);
    set_memory(1, 16, 8, 1, 2);
    set_memory(2, 8, 64, 0, 4);
    set_memory(5, 64, 13, 3, 3);
    words = {32'h0000_FFFF};
    write_words(EpCfg2, words);
    case (case_name)
      "mem_pass": begin
        mem_session(8'b0010_0111, 4'b1111);
        mem_session(8'b0000_0001, 4'b0001);
      end
      "mem_stuck": begin
        mem_stuck_en = 1'b1;
        mem_stuck_memory = 1;
        mem_stuck_address = 5;
        mem_stuck_bit = 3;
        mem_stuck_value = 1'b1;
        mem_session(8'b0000_0011, 4'b0011);
        // Every background gives failing reads, so the FIFO overflows
        mem_session(8'b0000_0010, 4'b1111);
        mem_stuck_en = 1'b0;
        mem_session(8'b0000_0010, 4'b0001);
      end
      "repair_pass": begin
        image = '0;
        for (int w = 0; w < ImageWords; w++) image[32*w+:32] = $urandom();
        chain_len = 37;
        if (dom_repair_done) report("repair done high before any repair");
        if (first_mismatch(image, 37, u_chain.shift_q) >= 0) report("passing chain expected to fail");
        repair_session(image, 37);
        chain_len = 512;
        repair_session(image, 512);
        if (rep_updates != 2) report($sformatf("%0d update strobes, expected 2", rep_updates));
      end
      "repair_broken": begin
        image = '0;
        for (int w = 0; w < ImageWords; w++) image[32*w+:32] = $urandom() | 32'h0101_0101;
        chain_len = 40;
        chain_break_en = 1'b1;
        chain_break_stage = 17;
        if (first_mismatch(image, 40, u_chain.shift_q) < 0) report("broken chain expected to pass");
        repair_session(image, 40);
        chain_break_en = 1'b0;
        chain_len = 41;
        repair_session(image, 40);
        if (rep_updates != 0) report("update strobe on a broken chain");
        if (dom_repair_done) report("repair done set without a passing repair");
      end
      "mem_abort": begin
        set_memory(3, 4096, 32, 2, 2);
        write_setup(RESP_OK);
        mem_test_cycles = 0;
        send_start(KIND_MEMORY, 8'b0000_1000, 4'b0001, RESP_OK);
        while (mem_test_cycles < 500) @(negedge clk);
        sched_abort = 1'b1;
        mem_abort_cycle = cycle;
        mem_abort_watch = 1'b1;
        wait_ended(final_status);
        $display("[%0d] memory session: verdict %s after abort, %0d test cycles", cycle,
                 final_status.verdict.name(), mem_test_cycles);
        if (final_status.verdict != VERDICT_ABORT)
          report($sformatf("verdict %s, expected ABORT", final_status.verdict.name()));
        while (!(ep_idle && host_idle[0])) @(negedge clk);
        sched_abort = 1'b0;
        mem_abort_watch = 1'b0;
        finish_session();
        mem_session(8'b0000_0001, 4'b0001);
      end
      "mem_refusals": begin
        march_elem_t bad;
        write_setup(RESP_OK);
        send_start(sess_kind_e'(2'd3), 8'h01, 4'h1, RESP_REFUSED);
        send_start(KIND_MEMORY, 8'h00, 4'h1, RESP_REFUSED);
        send_start(KIND_MEMORY, 8'h01, 4'h0, RESP_REFUSED);
        bad = mem_setup.elements[3];
        mem_setup.elements[3].op_count_m1 = 3'd6;
        write_setup(RESP_OK);
        send_start(KIND_MEMORY, 8'h01, 4'h1, RESP_REFUSED);
        mem_setup.elements[3].op_count_m1 = 3'd7;
        write_setup(RESP_OK);
        send_start(KIND_MEMORY, 8'h01, 4'h1, RESP_REFUSED);
        // An invalid element past the element count is not used
        mem_setup.elements[3] = bad;
        mem_setup.elements[6].op_count_m1 = 3'd7;
        // The LOGIC limits do not apply to other kinds
        words = {32'h0000_0000};
        write_words(EpCfg1, words);
        send_start(KIND_LOGIC, 8'h00, 4'h0, RESP_REFUSED);
        mem_session(8'b0000_0001, 4'b0001);
        image = '0;
        image[7:0] = 8'hA5;
        chain_len = 8;
        repair_session(image, 8);
      end
      "mem_reset": begin
        // Load the repair, then cut a memory session with the controller reset
        image = '0;
        image[31:0] = 32'h5A3C_0F96;
        chain_len = 32;
        repair_session(image, 32);
        set_memory(3, 2048, 32, 2, 2);
        write_setup(RESP_OK);
        mem_test_cycles = 0;
        send_start(KIND_MEMORY, 8'b0000_1000, 4'b0001, RESP_OK);
        while (mem_test_cycles < 300) @(negedge clk);
        rst_n = 1'b0;

        // Outputs held at the first edge, reset values from the second on
        @(posedge clk);
        #1;
        if (!dom_mem_test_en)
          report("memory test enable dropped before the second edge of the controller reset");
        @(posedge clk);
        #1;
        for (int n = 0; n < 9; n++) begin
          if (dom_mem_test_en || dom_mem_we || dom_mem_re || dom_rep_shift || dom_rep_update)
            report("memory or repair outputs active from the second edge of the controller reset");
          if (!dom_repair_done) report("repair done lost by the controller reset");
          @(negedge clk);
        end
        rst_n = 1'b1;
        session_open = 1'b0;
        end_watch = 1'b0;
        end_due = 1'b0;
        cpl_received = req_issued;
        begin
          int unsigned start;
          start = cycle;
          while (dom_iso_req) begin
            @(negedge clk);
            if (cycle - start > 20000) abandon("domain not released after the controller reset");
          end
        end
        if (!dom_repair_done) report("repair done lost after the recovery");
        repeat (20) @(negedge clk);
        mem_session(8'b0000_0001, 4'b0011);
        if (!dom_repair_done) report("repair done lost by a later session");
      end
      default: abandon({"unknown case ", case_name});
    endcase
  endtask

  // ==========================================================================
  // Group cases
  // ==========================================================================

  // Controller reset in the middle of a group session. The bench restarts
  // its group stream with a GSYNC whose header reaches the domain in the
  // first cycle after the reset, while the endpoint may still be in its
  // cluster reset, so a lost GSYNC is resent after the timeout.
  task automatic cut_session();
    /*verilator no_inline_task*/
    group_entry_t entry;
    int unsigned start;
    $display("[%0d] controller reset at shift pulse %0d", cycle, mon_pulses);
    @(negedge clk);
    rst_n = 1'b0;
    mon_armed = 1'b0;
    scan_armed = 1'b0;
    session_open = 1'b0;
    end_watch = 1'b0;
    end_due = 1'b0;
    cpl_received = req_issued;
    repeat (10) @(negedge clk);
    group_clear();
    entry.op = OP_GSYNC;
    entry.seq = 0;
    entry.addr = '0;
    entry.len = 0;
    entry.data = '0;
    group_window.push_back(entry);
    group_sync_seq = 0;
    group_next_seq = 1;
    group_need_sync = 1'b0;
    group_push(entry, group_mask);
    group_send_from = 1;
    group_release = 1'b1;
    @(negedge clk);
    if (!splice_flit.valid || !splice_flit.sop) report("no GSYNC header in the first cycle after reset");
    start = cycle;
    while (dom_iso_req || !group_idle()) begin
      @(negedge clk);
      if (cycle - start > 20000) abandon("domain not released or GSYNC not acknowledged after reset");
    end
    outside_check = 1'b1;
    session_cut = 1'b1;
  endtask

  task automatic read_status(output status_word_t status);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    wait_unicast_idle();
    read_words(EpStatus, 1, data);
    status = data[0];
  endtask

  task automatic expect_buffers(input int unsigned seeds, input int unsigned goldens,
                                input string step);
    /*verilator no_inline_task*/
    logic [MaxReadLen-1:0][31:0] data;
    wait_group_idle();
    wait_unicast_idle();
    read_words(EpBuffers, 1, data);
    if (data[0][1:0] != 2'(seeds) || data[0][9:8] != 2'(goldens))
      report($sformatf("%s: %0d seeds and %0d goldens buffered, expected %0d and %0d", step,
                       data[0][1:0], data[0][9:8], seeds, goldens));
  endtask

  task automatic expect_group_code(input resp_code_e code, input string step);
    /*verilator no_inline_task*/
    wait_group_idle();
    if (group_last_code != code)
      report($sformatf("%s: STATUS code %0h, expected %0h", step, group_last_code, code));
  endtask

  task automatic expect_state(input sess_state_e state, input string step);
    /*verilator no_inline_task*/
    status_word_t status;
    read_status(status);
    if (status.state != state)
      report($sformatf("%s: state %s, expected %s", step, status.state.name(), state.name()));
  endtask

  // Sends a group packet outside the window, with the seq the endpoint
  // expects next, and waits until it has left
  task automatic group_raw(input logic [NodeW-1:0] mask, input logic [RegAddrW-1:0] addr,
                           input logic [31:0] words[$]);
    /*verilator no_inline_task*/
    group_entry_t entry;
    wait_group_idle();
    entry.op = OP_GWRITE;
    entry.seq = group_next_seq;
    entry.addr = addr;
    entry.len = words.size();
    entry.data = '0;
    foreach (words[n]) entry.data[n] = words[n];
    group_push(entry, mask);
    while (group_tx.size() > 0) @(negedge clk);
    repeat (100) @(negedge clk);
  endtask

  // One group session: setup, START, GO by WRITE after WAIT_GO, a refill and
  // ENDED, with the domain released at the end
  task automatic group_session(input logic [31:0] cfg_words[$]);
    /*verilator no_inline_task*/
    logic [31:0] words[$];
    status_word_t status;
    ep_ctrl_t ctrl;
    int unsigned start;

    group_write(EpCfg0, cfg_words);
    for (int n = 0; n < 2; n++) begin
      words = {32'(n + 1), 32'(n + 7), 32'(n + 9), 32'(n), 32'(n)};
      group_write(EpSeedLo, words);
    end
    session_tag = session_tag + 1;
    ctrl = '0;
    ctrl.tag = session_tag;
    ctrl.start = 1'b1;
    words = {ctrl};
    outside_check = 1'b0;
    group_write(EpCtrl, words);
    start = cycle;
    do begin
      read_status(status);
      if (cycle - start > 20000) abandon("no WAIT_GO");
    end while (status.state != SESS_WAIT_GO);
    words = {32'h0000_0001};
    write_words(EpGo, words);
    // one more seed and golden for the three patterns
    for (int n = 2; n < 3; n++) begin
      start = cycle;
      do begin
        read_status(status);
        if (cycle - start > 20000) abandon("seed not consumed");
      end while (status.seeds_used_low < 4'(n - 1) && status.state != SESS_ENDED);
      words = {32'(n + 1), 32'(n + 7), 32'(n + 9), 32'(n), 32'(n)};
      group_write(EpSeedLo, words);
    end
    start = cycle;
    do begin
      read_status(status);
      if (cycle - start > 50000) abandon("group session did not end");
    end while (status.state != SESS_ENDED);
    if (status.seeds_used_low != 4'd3 || status.goldens_used_low != 4'd3)
      report($sformatf("group session used %0d seeds and %0d goldens, expected 3 and 3",
                       status.seeds_used_low, status.goldens_used_low));
    if (!(status.verdict inside {VERDICT_PASS, VERDICT_FAIL}))
      report($sformatf("group session verdict %s", status.verdict.name()));
    if (status.tag != session_tag)
      report($sformatf("group session ended with tag %02h, expected %02h", status.tag,
                       session_tag));
    while (dom_iso_req) @(negedge clk);
    repeat (4) @(negedge clk);
    outside_check = 1'b1;
  endtask

  logic go_seen_in_isolate;

  // Isolation, reset and shift requests while a case watches for them
  logic        domain_watch;
  int unsigned domain_requests;
  int unsigned scan_cycles;

  initial begin
    domain_watch = 1'b0;
    domain_requests = 0;
    scan_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n && domain_watch && (dom_iso_req || dom_rst_req)) domain_requests++;
    if (rst_n && dom_scan_en) scan_cycles++;
  end

  always @(negedge clk) begin
    if (u_domain.u_ep.regs_sess_go_p && u_domain.u_ep.u_session.state_q == SESS_ISOLATE)
      go_seen_in_isolate = 1'b1;
  end

  task automatic group_case();
    /*verilator no_inline_task*/
    logic [31:0] words[$];
    logic [31:0] cfg_words[$];
    logic [MaxReadLen-1:0][31:0] data;
    status_word_t status;
    ep_cfg0_t cfg0;
    ep_cfg1_t cfg1;
    ep_ctrl_t ctrl;
    int unsigned start;

    if (!group_mode) abandon("group cases need +group");
    cfg0 = '0;
    cfg0.reseed_interval = ReseedW'(1);
    cfg0.chain_len_m1 = ChainLenW'(7);
    cfg1 = '0;
    cfg1.window_len = WindowW'(1);
    cfg1.pattern_count = PatternW'(3);
    cfg_words = {cfg0, cfg1, 32'h0000_0100};
    plant_chain_len = 8;
    go_seen_in_isolate = 1'b0;
    case (case_name)
      "group_rules": begin
        // no member flag after reset: a group push is acknowledged and dropped
        words = {32'h1, 32'h2, 32'h3};
        group_write(EpSeedLo, words);
        expect_group_code(RESP_OK, "group push after reset");
        expect_buffers(0, 0, "group push after reset");

        // a group configuration write makes the endpoint a member
        group_write(EpCfg0, cfg_words);
        group_write(EpSeedLo, words);
        words = {32'h4, 32'h5};
        group_write(EpGoldenLo, words);
        expect_group_code(RESP_OK, "group pushes as a member");
        expect_buffers(1, 1, "group pushes as a member");

        // its own configuration write takes it out again
        words = {cfg1};
        write_words(EpCfg1, words);
        wait_unicast_idle();
        words = {32'h1, 32'h2, 32'h3};
        group_write(EpSeedLo, words);
        expect_group_code(RESP_OK, "group push after an own configuration write");
        expect_buffers(0, 0, "group push after an own configuration write");
        write_words(EpSeedLo, words);
        expect_buffers(1, 0, "own push outside the group");

        // a GWRITE whose mask leaves this node out is not applied
        group_write(EpCfg0, cfg_words);
        wait_group_idle();
        words = {32'h0000_0000};
        group_raw(4'b0110, EpCfg1, words);
        read_words(EpCfg1, 1, data);
        if (data[0] != cfg1) report($sformatf("EP_CFG1 %08h after a GWRITE for other nodes", data[0]));

        // GO outside WAIT_GO is acknowledged and ignored, from either stream
        words = {32'h0000_0001};
        group_write(EpGo, words);
        expect_group_code(RESP_OK, "GO in IDLE");
        write_words(EpGo, words);
        expect_state(SESS_IDLE, "GO in IDLE");

        // START and GO back to back: GO meets ISOLATE, then the abort meets WAIT_GO
        session_tag = session_tag + 1;
        ctrl = '0;
        ctrl.tag = session_tag;
        ctrl.start = 1'b1;
        outside_check = 1'b0;
        group_write(EpCfg0, cfg_words);
        words = {ctrl};
        group_write(EpCtrl, words);
        words = {32'h0000_0001};
        group_write(EpGo, words);
        wait_group_idle();
        repeat (100) @(negedge clk);
        if (!go_seen_in_isolate) report("GO did not reach the endpoint in ISOLATE");
        expect_state(SESS_WAIT_GO, "GO in ISOLATE");
        repeat (200) @(negedge clk);
        // The sequencer is not started, so the domain keeps its outside-test enables
        if (mon_pulses != 0 || dom_scan_en) report("shift or scan enable in WAIT_GO");
        sched_abort = 1'b1;
        start = cycle;
        do begin
          read_status(status);
          if (cycle - start > 20000) abandon("no ENDED after the abort in WAIT_GO");
        end while (status.state != SESS_ENDED);
        if (status.verdict != VERDICT_ABORT || status.tag != session_tag)
          report($sformatf("abort in WAIT_GO: verdict %s", status.verdict.name()));
        while (!(ep_idle && host_idle[0])) @(negedge clk);
        sched_abort = 1'b0;
        repeat (10) @(negedge clk);
        if (dom_iso_req) report("domain still isolated after the abort in WAIT_GO");
        if (mon_pulses != 0) report("shift pulses in a session aborted in WAIT_GO");
        outside_check = 1'b1;

        // a REPAIR START from the group stream is refused
        ctrl.tag = session_tag + 1;
        ctrl.kind = KIND_REPAIR;
        words = {ctrl};
        group_write(EpCtrl, words);
        expect_group_code(RESP_REFUSED, "group REPAIR START");
        expect_state(SESS_ENDED, "group REPAIR START");

        // a full group session, GO after WAIT_GO, then ENDED clears the flag
        group_session(cfg_words);
        words = {32'h1, 32'h2, 32'h3, 32'h4, 32'h5};
        group_write(EpSeedLo, words);
        expect_group_code(RESP_OK, "group push after ENDED");
        expect_buffers(0, 0, "group push after ENDED");
      end
      "group_scan_en": begin
        ep_cfg0_t los_cfg0;
        logic [31:0] los_words[$];
        status_word_t previous;

        // a member in LOS on a domain without a one-cycle scan enable
        if (ScanEnOneCycle) abandon("group_scan_en needs the build with the slow scan enable");
        los_cfg0 = cfg0;
        los_cfg0.launch_shift = 1'b1;
        los_cfg0.settle = SettleW'(1);
        los_words = {los_cfg0, cfg1, 32'h0000_0100};
        group_write(EpCfg0, los_words);
        expect_group_code(RESP_OK, "group setup in LOS");
        read_status(previous);
        domain_watch = 1'b1;

        // under the abort line the abort codes come first
        @(negedge clk);
        sched_abort = 1'b1;
        repeat (4) @(negedge clk);
        send_start(KIND_LOGIC, '0, '0, RESP_REFUSED);
        ctrl = '0;
        ctrl.tag = session_tag + 1;
        ctrl.start = 1'b1;
        words = {ctrl};
        group_write(EpCtrl, words);
        expect_group_code(RESP_OK, "group LOS START under the abort line");
        read_status(status);
        if (status.state != previous.state || status.tag != previous.tag)
          report($sformatf("LOS START under the abort line: state %s tag %02h, expected %s %02h",
                           status.state.name(), status.tag, previous.state.name(), previous.tag));
        @(negedge clk);
        sched_abort = 1'b0;
        repeat (4) @(negedge clk);

        // line low: the launch rule refuses both routes
        group_write(EpCtrl, words);
        expect_group_code(RESP_SCAN_EN, "group LOS START");
        send_start(KIND_LOGIC, '0, '0, RESP_SCAN_EN);
        read_status(status);
        if (status.state != previous.state || status.tag != previous.tag)
          report($sformatf("refused LOS START: state %s tag %02h, expected %s %02h",
                           status.state.name(), status.tag, previous.state.name(), previous.tag));
        $display("[%0d] refused LOS START: STATUS code %0h, state %s, tag %02h", cycle,
                 group_last_code, status.state.name(), status.tag);
        if (domain_requests != 0 || scan_cycles != 0)
          report("a refused LOS START isolated or shifted the domain");
        domain_watch = 1'b0;

        // LOC with S of 1 runs
        cfg0.settle = SettleW'(1);
        cfg_words = {cfg0, cfg1, 32'h0000_0100};
        group_session(cfg_words);
        if (scan_cycles == 0) report("no shift in the LOC group session after the refusals");
      end
      "group_abort_start": begin
        int unsigned statuses;
        status_word_t previous;

        // member with its setup, then the abort line
        group_write(EpCfg0, cfg_words);
        for (int n = 0; n < 2; n++) begin
          words = {32'(n + 1), 32'(n + 7), 32'(n + 9), 32'(n), 32'(n)};
          group_write(EpSeedLo, words);
        end
        expect_group_code(RESP_OK, "group setup");
        read_status(previous);
        if (previous.state != SESS_IDLE)
          report($sformatf("state %s before the abort line", previous.state.name()));
        @(negedge clk);
        sched_abort = 1'b1;
        domain_watch = 1'b1;
        repeat (4) @(negedge clk);

        // START by WRITE is refused
        send_start(KIND_LOGIC, '0, '0, RESP_REFUSED);
        read_status(status);
        if (status.state != previous.state || status.tag != previous.tag)
          report($sformatf("WRITE START under the abort line: state %s tag %02h, expected %s %02h",
                           status.state.name(), status.tag, previous.state.name(), previous.tag));

        // START by GWRITE is acknowledged with OK and dropped
        statuses = group_status_count;
        ctrl = '0;
        ctrl.tag = session_tag + 1;
        ctrl.start = 1'b1;
        words = {ctrl};
        group_write(EpCtrl, words);
        expect_group_code(RESP_OK, "group START under the abort line");
        if (group_status_count == statuses)
          report("no STATUS acknowledged the group START under the abort line");
        repeat (200) @(negedge clk);
        read_status(status);
        if (status.state != previous.state || status.tag != previous.tag)
          report($sformatf("GWRITE START under the abort line: state %s tag %02h, expected %s %02h",
                           status.state.name(), status.tag, previous.state.name(), previous.tag));
        expect_buffers(0, 0, "under the abort line");
        if (domain_requests != 0)
          report($sformatf("%0d cycles of isolation or reset request under the abort line",
                           domain_requests));
        if (scan_cycles != 0) report("scan enable under the abort line");

        // line down: the next group START runs a session
        @(negedge clk);
        sched_abort = 1'b0;
        domain_watch = 1'b0;
        repeat (4) @(negedge clk);
        group_session(cfg_words);
        if (scan_cycles == 0) report("no shift in the group session after the abort line fell");
      end
      default: abandon({"unknown case ", case_name});
    endcase
    wait_group_idle();
    wait_unicast_idle();
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string       casedir;
    int unsigned sessions;
    logic        memory_case;

    sessions = 0;
    group_mode = $test$plusargs("group");
    if (!$value$plusargs("group_mask=%h", group_mask)) group_mask = 4'b0011;
    if (!$value$plusargs("group_corrupt=%d", group_corrupt_pct)) group_corrupt_pct = 0;
    if (!$value$plusargs("go_delay=%d", go_delay_max)) go_delay_max = 100;
    if (!$value$plusargs("group_cut=%d", group_cut)) group_cut = 0;

    rst_n = 1'b1;
    por_n = 1'b1;
    sched_abort = 1'b0;
    host_cfg = '0;
    host_cfg.attempt_limit = 4'd4;
    host_cfg.response_timeout = TimeoutW'(1000);
    host_cfg.inject_arm = 1'b0;
    host_cfg.inject_op = OP_WRITE;
    host_cfg.inject_dst = 4'd0;
    plant_chain_len = 1;
    plant_stuck_en = 1'b0;
    plant_stuck_chain = 0;
    plant_stuck_flop = 0;
    plant_stuck_value = 1'b0;
    plant_stuck_capture_only = 1'b0;
    plant_xprone_en = 1'b0;
    plant_xprone_chains = '0;
    for (int n = 0; n < NumMemories; n++) mem_read_latency[n] = 1;
    mem_stuck_en = 1'b0;
    mem_stuck_memory = 0;
    mem_stuck_address = 0;
    mem_stuck_bit = 0;
    mem_stuck_value = 1'b0;
    chain_len = 1;
    chain_break_en = 1'b0;
    chain_break_stage = 0;

    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("TEST FAILED: no +case given");
      $fatal(1, "no case");
    end
    // Memory and repair cases need no case file
    memory_case = case_name.substr(0, 3) == "mem_" || case_name.substr(0, 5) == "repair" ||
        case_name.substr(0, 5) == "group_";
    if (!memory_case) begin
      for (int n = 0; n < CaseWords; n++) case_mem[n] = '0;
      $readmemh({casedir, "/", case_name, ".hex"}, case_mem);
      case_ptr = 0;
      if (next_word() != CaseMagic) begin
        $display("TEST FAILED: case file %s/%s.hex not readable", casedir, case_name);
        $fatal(1, "case file");
      end
      sessions = next_word();
    end

    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    rst_n = 1'b0;
    por_n = 1'b0;
    repeat (10) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    bench_ready = 1'b1;
    outside_check = 1'b1;

    if (case_name.substr(0, 5) == "group_") group_case();
    else if (memory_case) mem_case();
    else sessions_loop(sessions);

    if (group_mode) begin
      $display("group packets returned %0d, group resends %0d", group_returned, group_resends);
      if (group_returned == 0) report("no group packet came back past node 0");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

  task automatic sessions_loop(input int unsigned sessions);
    /*verilator no_inline_task*/
    int unsigned first_word;
    for (session_index = 0; session_index < sessions; session_index++) begin
      first_word = case_ptr;
      run_session();
      // A session cut by the reset runs again from its first word
      if (session_cut) begin
        session_cut = 1'b0;
        case_ptr = first_word;
        run_session();
      end
      repeat (10) @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 3_000_000;
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
