// =============================================================================
// tb_ring_g2.sv
// Old group packet held on a ring link
// =============================================================================

module tb_ring_g2;
  import jlb_pkg::*;
  import tb_ring_pkg::*;

  // ===========================================================================
  // Limits and case values
  // ===========================================================================

  localparam longint MaxCycles = 200000;
  localparam int DrainLimit = 40000;
  localparam int ResponseTimeout = 400;
  localparam int AttemptLimit = 15;
  localparam int PowerOffCycles = 80;
  localparam int FailedWhileOff = 14;
  localparam int ReleaseMargin = 40;
  localparam int HoldLimit = 400;
  localparam logic [SeqW-1:0] HeldSeq = 4'd14;
  localparam logic [NumDomains-1:0] Member = 4'b0001;
  localparam logic [NumDomains-1:0] MoveMask = 4'b0010;

  `include "tb_ring_clock.svh"

  // ===========================================================================
  // Host, nodes, endpoint links, register models and link stages
  // ===========================================================================

  `include "tb_ring_host.svh"
  `include "tb_ring_nodes.svh"
  `include "tb_ring_models.svh"

  assign regs_host_cfg = host_cfg;

  // Link k carries the words into node k, link 4 the words back to the host
  for (genvar k = 0; k < NumLinks; k++) begin : g_link
    tb_ring_hold u_hold (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_flit (link_raw[k]),
        .out_flit(link_out[k])
    );
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  typedef struct {
    int         chan;
    int         mask;
    pkt_op_e    op;
    int         len;
    int         addr;
    bit         must_fail;
    bit         done;
    bit         link_error;
    resp_code_e code;
  } request_t;

  request_t requests    [$];
  int       pending     [NumChannels] [$];
  int       outstanding [NumChannels] [$];
  int       beat        [NumChannels];
  int       applied     [NumDomains] [$];
  int       errors;

  function automatic int group_write(int mask, int len, int addr, bit must_fail);
    request_t r;

    r.chan = GroupChannel;
    r.mask = mask;
    r.op = OP_WRITE;
    r.len = len;
    r.addr = addr;
    r.must_fail = must_fail;
    r.done = 1'b0;
    r.link_error = 1'b0;
    r.code = RESP_OK;
    requests.push_back(r);
    pending[GroupChannel].push_back(requests.size() - 1);
    return requests.size() - 1;
  endfunction

  function automatic int beats(int id);
    return requests[id].op == OP_WRITE ? requests[id].len + 1 : 1;
  endfunction

  function automatic logic [RingW-1:0] beat_word(int id, int index);
    chan_cmd_t command;

    if (index > 0) return payload_word(id, index - 1, 8'h3C);
    command = '0;
    command.dst = NodeW'(requests[id].mask);
    command.op = requests[id].op;
    command.len = LenW'(requests[id].len);
    command.addr = RegAddrW'(requests[id].addr);
    return RingW'(command);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  typedef struct {
    longint     at;
    pkt_op_e    op;
    logic [3:0] seq;
    logic [3:0] dst;
  } sent_t;

  typedef struct {
    longint     at;
    pkt_op_e    op;
    logic [3:0] gack;
  } response_t;

  sent_t     group_sent        [$];
  response_t member_responses  [$];
  longint    fall_cycle;
  longint    release_cycle;
  int        undeliverable;
  int        group_link_errors;
  int        power_fails;
  int        link_errors;

  always @(posedge clk) begin
    pkt_hdr_t   header;
    resp_addr_t response_addr;
    int         id;

    if (!rst_n) begin
      for (int c = 0; c < NumChannels; c++) beat[c] = 0;
    end else begin
      cycle++;

      // Beats taken
      for (int c = 0; c < NumChannels; c++)
        if (chan_host_req_valid[c] && host_chan_req_ready[c]) void'(take_beat(c));

      // Completions in request order
      for (int c = 0; c < NumChannels; c++) begin
        if (host_chan_cpl_valid[c]) begin
          id = complete(c);
          if (id < 0) continue;
          requests[id].done = 1'b1;
          requests[id].link_error = host_chan_cpl[c].link_error;
          requests[id].code = host_chan_cpl[c].code;
        end
      end

      // Group words applied by each endpoint
      for (int d = 0; d < NumDomains; d++)
        if (link_ep_wr_valid[d] && link_ep_wr_group[d])
          applied[d].push_back(payload_id(link_ep_wr_data[d]));

      // Group packets leaving the host, responses of the member reaching it
      header = pkt_hdr_t'(link_raw[0].data);
      if (link_raw[0].valid && link_raw[0].sop && is_group_op(header.op))
        group_sent.push_back('{at: cycle, op: header.op, seq: header.seq, dst: header.dst});
      header = pkt_hdr_t'(link_out[ReturnLink].data);
      response_addr = resp_addr_t'(header.addr);
      if (link_out[ReturnLink].valid && link_out[ReturnLink].sop && header.src == 0 &&
          (header.op == OP_STATUS || header.op == OP_NACK))
        member_responses.push_back('{at: cycle, op: header.op, gack: response_addr.gack});

      if (!dom_pwr_on[0] && fall_cycle < 0) fall_cycle = cycle;
      if (host_regs_undeliverable_p) undeliverable++;
      if (host_regs_group_link_error_p) group_link_errors++;
      power_fails += $countones(host_regs_power_fail_p);
      link_errors += $countones(host_regs_link_error_p);
    end
  end

  // Channel beats, on the falling edge
  always @(negedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (rst_n && pending[c].size() > 0) begin
        chan_host_req_valid[c] = 1'b1;
        chan_host_req_data[c]  = beat_word(pending[c][0], beat[c]);
        chan_host_req_last[c]  = beat[c] == beats(pending[c][0]) - 1;
      end else begin
        chan_host_req_valid[c] = 1'b0;
        chan_host_req_data[c]  = '0;
        chan_host_req_last[c]  = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic wait_done(int id);
    int guard;

    guard = 0;
    while (!requests[id].done && guard < DrainLimit) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // Every group write that completed without link_error was applied once,
  // word by word, by each member of its mask and by no other endpoint, and a
  // write that had to fail was applied nowhere
  task automatic check_delivery();
    int count;

    foreach (requests[id]) begin
      if (requests[id].chan != GroupChannel) continue;
      if (!requests[id].done) fail($sformatf("request %0d never completed", id));
      if (requests[id].must_fail && !requests[id].link_error)
        fail($sformatf("request %0d completed without link_error", id));
      if (!requests[id].must_fail && requests[id].link_error)
        fail($sformatf("request %0d failed with link_error", id));
      if (!requests[id].link_error && requests[id].code != RESP_OK)
        fail($sformatf("request %0d completed with code %0d", id, requests[id].code));
      for (int d = 0; d < NumDomains; d++) begin
        count = 0;
        for (int k = 0; k < applied[d].size(); k++) if (applied[d][k] == id) count++;
        if (requests[id].mask[d] && requests[id].done && !requests[id].link_error)
          expect_equal($sformatf("words of request %0d applied by member %0d", id, d), count,
                       requests[id].len);
        else if (count != 0)
          fail($sformatf("request %0d applied %0d words at endpoint %0d", id, count, d));
      end
    end
    for (int d = 0; d < NumDomains; d++)
      for (int k = 1; k < applied[d].size(); k++)
        if (applied[d][k] < applied[d][k-1])
          fail($sformatf("endpoint %0d applied request %0d after %0d", d, applied[d][k],
                         applied[d][k-1]));
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  string  hold;
  int     release_after;
  int     first;
  int     move_next;
  sent_t  gsync;
  bit     gsync_seen;
  int     gsync_sends;
  bit     old_ack_seen;
  longint old_ack_cycle;

  initial begin
    if (!$value$plusargs("hold=%s", hold)) hold = "status";
    if (!$value$plusargs("release=%d", release_after))
      release_after = ResponseTimeout - ReleaseMargin;
    errors = 0;
    cycle = 0;
    fall_cycle = -1;
    release_cycle = -1;
    status_period = 0;
    chan_host_req_valid = '0;
    chan_host_req_last = '0;
    chan_host_req_data = '0;
    dom_pwr_on = '1;
    host_cfg = '0;
    host_cfg.attempt_limit = 4'(AttemptLimit);
    host_cfg.response_timeout = 16'(ResponseTimeout);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Member 1 alone takes GSYNC 0 and GWRITE 1 to 13
    for (int i = 0; i < int'(HeldSeq) - 1; i++) void'(group_write(MoveMask, 1, 'h10 + i, 1'b0));
    drain();
    move_next = group_sent.size() > 0 ? int'(group_sent[$].seq) + 1 : 0;
    expect_equal("group seq after the first move", move_next, HeldSeq);

    // GSYNC 14 to member 0, held on its way to the member or its STATUS
    // held on the way back
    case (hold)
      "status": begin
        g_link[ReturnLink].u_hold.match_op   = OP_STATUS;
        g_link[ReturnLink].u_hold.match_node = 4'd0;
        g_link[ReturnLink].u_hold.gack_match = 1'b1;
        g_link[ReturnLink].u_hold.match_gack = HeldSeq + 1'b1;
        g_link[ReturnLink].u_hold.arm        = 1'b1;
      end
      "gsync": begin
        g_link[0].u_hold.match_op   = OP_GSYNC;
        g_link[0].u_hold.match_node = NodeW'(Member);
        g_link[0].u_hold.arm        = 1'b1;
      end
      default: fail($sformatf("unknown hold %s", hold));
    endcase
    first = group_write(Member, 2, 'h40, 1'b1);
    for (int guard = 0; guard < HoldLimit; guard++) begin
      if (g_link[0].u_hold.held || g_link[ReturnLink].u_hold.held) break;
      @(posedge clk);
    end
    if (!g_link[0].u_hold.held && !g_link[ReturnLink].u_hold.held) fail("nothing was held");

    // Member 0 loses power. The request behind the GSYNC and fourteen more
    // that name it fail without a send and take seq 15 and 0 to 13.
    @(negedge clk);
    dom_pwr_on[0] = 1'b0;
    for (int i = 0; i < FailedWhileOff; i++) void'(group_write(Member, 1, 'h50 + i, 1'b1));
    wait_done(first);
    while (pending[GroupChannel].size() > 0 || outstanding[GroupChannel].size() > 0)
      @(posedge clk);
    while (cycle < fall_cycle + PowerOffCycles) @(posedge clk);
    @(negedge clk);
    dom_pwr_on[0] = 1'b1;

    // Member 0 named again. With the STATUS held, the first new GSYNC is
    // lost on the link into node 0, so only its resend can count the member.
    if (hold == "status") begin
      g_link[0].u_hold.match_op   = OP_GSYNC;
      g_link[0].u_hold.match_node = NodeW'(Member);
      g_link[0].u_hold.drop       = 1'b1;
      g_link[0].u_hold.arm        = 1'b1;
    end
    void'(group_write(Member, 2, 'h60, 1'b0));
    void'(group_write(Member, 3, 'h64, 1'b0));
    while (cycle < fall_cycle + release_after) @(posedge clk);
    @(negedge clk);
    release_cycle = cycle;
    g_link[0].u_hold.release_req = 1'b1;
    g_link[ReturnLink].u_hold.release_req = 1'b1;
    drain();

    // A write after both packets of the old group are gone
    void'(group_write(Member, 1, 'h70, 1'b0));
    drain();

    // First GSYNC after the power loss and its quiet time
    gsync_seen  = 1'b0;
    gsync_sends = 0;
    foreach (group_sent[k]) begin
      if (group_sent[k].at < fall_cycle || group_sent[k].op != OP_GSYNC) continue;
      if (!gsync_seen) gsync = group_sent[k];
      gsync_seen = 1'b1;
      if (group_sent[k].seq == gsync.seq) gsync_sends++;
    end
    // The old acknowledgement reaches the host after the release and before
    // the new GSYNC leaves
    old_ack_seen = 1'b0;
    foreach (member_responses[k]) begin
      if (member_responses[k].at < release_cycle) continue;
      if (gsync_seen && member_responses[k].at > gsync.at) continue;
      if (member_responses[k].gack == HeldSeq + 1'b1 && !old_ack_seen) begin
        old_ack_seen  = 1'b1;
        old_ack_cycle = member_responses[k].at;
      end
    end
    $display("MEASURE g2 hold=%s release=%0d gsync_seq=%0d gsync_after_fall=%0d sends=%0d %s",
             hold, release_cycle - fall_cycle, gsync.seq, gsync.at - fall_cycle, gsync_sends,
             $sformatf("old_ack_at=%0d", old_ack_seen ? old_ack_cycle - fall_cycle : -1));

    if (!gsync_seen) begin
      fail("no GSYNC after the power loss");
    end else begin
      expect_equal("seq of the first GSYNC after the power loss", gsync.seq, HeldSeq);
      expect_equal("mask of the first GSYNC after the power loss", gsync.dst, Member);
      if (gsync.at - fall_cycle < ResponseTimeout)
        fail($sformatf("first GSYNC %0d cycles after dom_pwr_on fell, response timeout %0d",
                       gsync.at - fall_cycle, ResponseTimeout));
    end
    expect_equal("packets held", g_link[0].u_hold.captures + g_link[ReturnLink].u_hold.captures,
                 1);
    expect_equal("held packets released",
                 g_link[0].u_hold.releases + g_link[ReturnLink].u_hold.releases, 1);
    if (hold == "status") begin
      expect_equal("new GSYNC lost", g_link[0].u_hold.drops, 1);
      if (gsync_sends < 2) fail("the lost GSYNC was never resent");
    end
    if (!old_ack_seen) fail("the old acknowledgement did not reach the host before the new GSYNC");
    expect_equal("undeliverable pulses", undeliverable, 0);
    expect_equal("group link error pulses", group_link_errors, 0);
    expect_equal("power failure pulses", power_fails, 0);
    expect_equal("destination link error pulses", link_errors, 0);
    check_delivery();
    if (!host_sched_group_idle) fail("group idle low at the end");

    finish_test();
  end

  `include "tb_ring_channels.svh"

endmodule
