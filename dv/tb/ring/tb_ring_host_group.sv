// =============================================================================
// tb_ring_host_group.sv
// Ring host group channel against behavioral group nodes
// =============================================================================

module tb_ring_host_group;
  import jlb_pkg::*;
  import tb_ring_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam longint MaxCycles = 400000;
  localparam int DrainLimit = 60000;
  localparam int RefuseBase = 'h700;
  localparam int Unicast = 0;

  `include "tb_ring_clock.svh"

  // ===========================================================================
  // Host, group nodes and link faults
  // ===========================================================================

  // Faults: one-shot flips by link and op, and a random rate per link
  int                                        shot_count                   [NumLinks] [16];
  int                                        shot_mask                    [NumLinks];
  int                                        fault_rate                   [NumLinks];
  logic         [           15:0]            fault_ops;
  int                                        flips;

  `include "tb_ring_host.svh"

  assign regs_host_cfg = host_cfg;

  for (genvar d = 0; d < NumDomains; d++) begin : g_node
    tb_group_node #(
        .NodeId(d)
    ) u_node (
        .clk          (clk),
        .rst_n        (rst_n),
        .dom_pwr_on   (dom_pwr_on[d]),
        .status_period(status_period),
        .ring_in_flit (link_out[d]),
        .ring_out_flit(link_raw[d+1])
    );
  end

  // Link k carries the words into node k, link 4 the words back to the host.
  // A flip of bit 0 of the trailer always breaks the CRC.
  for (genvar k = 0; k < NumLinks; k++) begin : g_link
    bit flip_pkt;
    bit flip_now;
    always_comb begin
      link_out[k] = link_raw[k];
      flip_now = link_raw[k].valid && link_raw[k].eop && flip_pkt;
      if (flip_now) link_out[k].data[0] = ~link_raw[k].data[0];
    end
    always @(posedge clk) begin
      pkt_hdr_t hdr;
      if (link_raw[k].valid && link_raw[k].sop) begin
        hdr = pkt_hdr_t'(link_raw[k].data);
        flip_pkt = 0;
        if (shot_count[k][hdr.op] > 0 && (shot_mask[k] == 0 || shot_mask[k] == int'(hdr.dst))) begin
          shot_count[k][hdr.op]--;
          flip_pkt = 1;
        end else if (fault_rate[k] > 0 && fault_ops[hdr.op] && int'($urandom_range(
                9999, 0
            )) < fault_rate[k]) begin
          flip_pkt = 1;
        end
        if (link_raw[k].eop) flip_pkt = 0;
      end
      if (flip_now) begin
        flips++;
        flip_pkt = 0;
      end
    end
  end

  // ===========================================================================
  // Requests and channels
  // ===========================================================================

  typedef struct {
    int         chan;
    int         mask;        // member mask, or the destination bit of a unicast request
    pkt_op_e    op;
    int         len;
    int         addr;
    longint     t_present;
    longint     t_take;
    longint     t_done;
    bit         done;
    bit         link_error;
    bit         may_fail;
    bit         must_fail;
    bit         abandoned;
    resp_code_e code;
  } req_t;

  typedef struct {
    pkt_op_e op;
    bit      link_error;
  } cpl_seen_t;

  req_t                     reqs                    [          $];
  cpl_seen_t                group_cpls              [          $];
  longint                   first_cycle_after_reset;
  int                       sim_edges;
  int                       shown                   [NumChannels];
  int                       g_node_logs_group       [ NumDomains] [$];
  int                       g_node_logs_unicast     [ NumDomains] [$];
  int                       pending                 [NumChannels] [$];
  int                       outstanding             [NumChannels] [$];
  int                       beat                    [NumChannels];
  int                       errors;
  bit                       may_fail_group;
  bit                       offer_in_reset;
  logic   [NumChannels-1:0] first_valid;
  bit                       beat_gaps;

  function automatic int add(int chan, int mask, pkt_op_e op, int len, int addr);
    req_t r;
    r.chan = chan;
    r.mask = mask;
    r.op = op;
    r.len = len;
    r.addr = addr;
    r.t_present = -1;
    r.t_take = -1;
    r.t_done = 0;
    r.done = 0;
    r.link_error = 0;
    r.may_fail = 0;
    r.must_fail = 0;
    r.abandoned = 0;
    r.code = RESP_OK;
    reqs.push_back(r);
    pending[chan].push_back(reqs.size() - 1);
    return reqs.size() - 1;
  endfunction

  function automatic int group_write(int mask, int len, int addr);
    return add(GroupChannel, mask, OP_WRITE, len, addr);
  endfunction

  function automatic logic [RingW-1:0] beat_word(int id, int index);
    chan_cmd_t cmd;
    if (index > 0) return {id[19:0], 4'(index - 1), 8'hA5};
    cmd = '0;
    cmd.dst = NodeW'(reqs[id].mask);
    cmd.op = reqs[id].op;
    cmd.len = LenW'(reqs[id].len);
    cmd.addr = RegAddrW'(reqs[id].addr);
    return RingW'(cmd);
  endfunction

  function automatic int beats(int id);
    return (reqs[id].op == OP_WRITE) ? reqs[id].len + 1 : 1;
  endfunction

  // The code a member gives a write, by the refusal ranges of the nodes
  function automatic resp_code_e member_code(int node, int addr, int len);
    for (int a = addr; a < addr + len; a++) begin
      if (a >= RefuseBase + 16 * node && a < RefuseBase + 16 * node + 16) return RESP_REFUSED;
    end
    return RESP_OK;
  endfunction

  function automatic resp_code_e expected_code(int id);
    resp_code_e code;
    code = RESP_OK;
    for (int d = 0; d < NumDomains; d++) begin
      if (reqs[id].mask[d] && member_code(d, reqs[id].addr, reqs[id].len) > code)
        code = member_code(d, reqs[id].addr, reqs[id].len);
    end
    return code;
  endfunction

  // ===========================================================================
  // Host output reference: GSYNC and new sends of the group stream
  // ===========================================================================

  logic [      SeqW-1:0] next_group_seq;
  logic [NumDomains-1:0] sync_mask_ref;
  int                    gsync_sends;
  int                    gsync_new;
  int                    gwrite_new;
  int                    group_resends;
  int                    inject_bad;
  int                    inject_done;
  int                    undeliverable;
  int                    group_link_errors;
  int                    unicast_link_errors;
  int                    power_fails;
  int                    returned;
  int                    reads_sent;
  logic [      SeqW-1:0] last_gsync_seq;
  bit                    in_pkt;
  logic [     RingW-1:0] mon_words           [$];
  int                    group_sent_ids      [$];

  function automatic void monitor_host_crc(logic [RingW-1:0] words[$]);
    logic [CrcW-1:0] crc;
    crc = CrcInit;
    for (int i = 0; i < words.size() - 1; i++) crc = crc16_step(crc, words[i], RingW);
    crc = crc16_step(crc, words[words.size()-1], RingW / 2);
    if (crc != words[words.size()-1][15:0]) inject_bad++;
  endfunction

  // Request number of every GWRITE sent, first sends and resends
  function automatic void monitor_host_payload(logic [RingW-1:0] words[$]);
    pkt_hdr_t hdr;
    hdr = pkt_hdr_t'(words[0]);
    if (hdr.op == OP_GWRITE && words.size() > 2) group_sent_ids.push_back(int'(words[1][31:12]));
  endfunction

  // Taken at the header, with the power and pulses of the same cycle
  function automatic void monitor_host_header(pkt_hdr_t hdr);
    logic [SeqW-1:0] back;
    if (hdr.op == OP_READ) reads_sent++;
    if (!is_group_op(hdr.op)) return;
    // A request failed without a send takes a seq, so a GSYNC may skip ahead
    back = next_group_seq - hdr.seq;
    if (hdr.op == OP_GSYNC && (back == '0 || back > SeqW'(WindowDepth))) begin
      next_group_seq = hdr.seq;
    end
    if (hdr.seq == next_group_seq) begin
      next_group_seq = next_group_seq + 1'b1;
      if (hdr.op == OP_GSYNC) begin
        gsync_new++;
        gsync_sends++;
        last_gsync_seq = hdr.seq;
        sync_mask_ref = hdr.dst;
      end else begin
        gwrite_new++;
        if ((hdr.dst & ~sync_mask_ref) != '0)
          fail($sformatf(
               "GWRITE seq %0d to mask %b without GSYNC (synchronized %b)",
               hdr.seq,
               hdr.dst,
               sync_mask_ref
               ));
        sync_mask_ref = hdr.dst;
      end
    end else begin
      back = next_group_seq - hdr.seq;
      if (back == '0 || back > SeqW'(WindowDepth))
        fail($sformatf("group packet seq %0d outside the window (next %0d)", hdr.seq, next_group_seq
             ));
      group_resends++;
      if (hdr.op == OP_GSYNC) gsync_sends++;
    end
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  always @(posedge clk) begin
    int id;
    // From a random start the flops take their reset at the first edge
    if (!rst_n && sim_edges > 0 && host_chan_req_ready != '0) fail("a beat was taken during reset");
    sim_edges++;
    if (!rst_n) begin
      next_group_seq = '0;
      sync_mask_ref = '0;
      in_pkt = 0;
      first_cycle_after_reset = cycle + 1;
    end else begin
      cycle++;
      if (cycle == first_cycle_after_reset) first_valid = chan_host_req_valid;

      // Beats taken
      for (int c = 0; c < NumChannels; c++) begin
        if (chan_host_req_valid[c] && host_chan_req_ready[c]) begin
          id = take_beat(c);
          if (id >= 0) reqs[id].t_take = cycle;
          shown[c] = -1;
        end
      end

      // Completions in request order
      for (int c = 0; c < NumChannels; c++) begin
        if (host_chan_cpl_valid[c]) begin
          id = complete(c);
          if (id < 0) continue;
          if (c == GroupChannel)
            group_cpls.push_back('{op: host_chan_cpl[c].op,
                                   link_error: host_chan_cpl[c].link_error});
          reqs[id].done = 1;
          reqs[id].t_done = cycle;
          reqs[id].link_error = host_chan_cpl[c].link_error;
          reqs[id].code = host_chan_cpl[c].code;
          if (host_chan_cpl[c].op != reqs[id].op)
            fail($sformatf("request %0d: completion op %s", id, op_name(host_chan_cpl[c].op)));
          if (host_chan_cpl[c].link_error && !reqs[id].may_fail && !reqs[id].must_fail &&
              !(c == GroupChannel && may_fail_group))
            fail($sformatf("request %0d on channel %0d failed with link_error", id, c));
          if (!host_chan_cpl[c].link_error && reqs[id].must_fail)
            fail($sformatf("request %0d should have failed", id));
        end
      end

      // Idle flags stay low while a request holds the domain
      foreach (reqs[i]) begin
        if (reqs[i].t_present >= 0 && reqs[i].t_present < cycle - 1 && !reqs[i].done &&
            !reqs[i].abandoned) begin
          for (int d = 0; d < NumDomains; d++) begin
            if (reqs[i].mask[d] && host_sched_idle[d])
              fail($sformatf("idle[%0d] high while request %0d holds it", d, i));
          end
          if (reqs[i].chan == GroupChannel && host_sched_group_idle)
            fail($sformatf("group idle high while request %0d is outstanding", i));
        end
      end

      // Pulses
      if (host_regs_undeliverable_p) undeliverable++;
      if (host_regs_inject_done_p) inject_done++;
      if (host_regs_group_link_error_p) begin
        group_link_errors++;
        sync_mask_ref = '0;
      end
      unicast_link_errors += $countones(host_regs_link_error_p);
      power_fails += $countones(host_regs_power_fail_p);
      sync_mask_ref = sync_mask_ref & dom_pwr_on;

      if (link_out[ReturnLink].valid && link_out[ReturnLink].sop && is_group_op(
              pkt_op_e'(link_out[ReturnLink].data[23:20])
          ))
        returned++;

      // Host output packets
      if (link_raw[0].valid) begin
        if (link_raw[0].sop) begin
          mon_words.delete();
          in_pkt = 1;
          monitor_host_header(pkt_hdr_t'(link_raw[0].data));
        end
        if (in_pkt) mon_words.push_back(link_raw[0].data);
        if (in_pkt && link_raw[0].eop) begin
          in_pkt = 0;
          monitor_host_crc(mon_words);
          monitor_host_payload(mon_words);
        end
      end
    end
  end

  // Channel drivers, on the falling edge. A beat once shown stays until taken.
  always @(negedge clk) begin
    int id;
    bit held;
    for (int c = 0; c < NumChannels; c++) begin
      held = chan_host_req_valid[c] && rst_n && pending[c].size() > 0 && shown[c] == beat[c];
      if ((rst_n || offer_in_reset) && pending[c].size() > 0 &&
          (held || !(beat_gaps && beat[c] > 0 && $urandom_range(
              3, 0
          ) == 0))) begin
        id = pending[c][0];
        if (reqs[id].t_present < 0) reqs[id].t_present = cycle;
        chan_host_req_valid[c] = 1'b1;
        chan_host_req_data[c] = beat_word(id, beat[c]);
        chan_host_req_last[c] = (beat[c] == beats(id) - 1);
        shown[c] = beat[c];
      end else begin
        chan_host_req_valid[c] = 1'b0;
        chan_host_req_data[c] = '0;
        chan_host_req_last[c] = 1'b0;
        shown[c] = -1;
      end
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic reset_begin();
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      foreach (outstanding[c][i]) reqs[outstanding[c][i]].abandoned = 1;
      outstanding[c].delete();
      if (beat[c] > 0) reqs[pending[c].pop_front()].abandoned = 1;
      foreach (pending[c][i]) reqs[pending[c][i]].t_present = -1;
      beat[c] = 0;
    end
  endtask

  task automatic reset_end(int hold);
    /*verilator no_inline_task*/
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random group writes over the given masks, with unicast writes beside them
  task automatic random_traffic(int n, int masks[$], bit unicast);
    /*verilator no_inline_task*/
    int mask;
    for (int i = 0; i < n; i++) begin
      mask = masks[$urandom_range(masks.size()-1, 0)];
      void'(group_write(mask, $urandom_range(MaxPayload, 1), $urandom_range('h100, 0)));
      if (unicast) begin
        for (int d = 0; d < NumDomains; d++) begin
          if ($urandom_range(1, 0)) void'(add(d, 1 << d, OP_WRITE, $urandom_range(4, 1), 'h200));
        end
      end
      while (pending[GroupChannel].size() > 6) @(posedge clk);
    end
  endtask

  // Every write completed without link_error was applied once by every
  // member and by nothing else, and each member applied in request order
  task automatic check_delivery();
    /*verilator no_inline_task*/
    int count[NumDomains];
    int last;
    foreach (reqs[id]) begin
      if (!reqs[id].done && !reqs[id].abandoned) continue;
      for (int d = 0; d < NumDomains; d++) count[d] = 0;
      for (int d = 0; d < NumDomains; d++) begin
        if (reqs[id].chan == GroupChannel) begin
          for (int k = 0; k < g_node_logs_group[d].size(); k++)
          if (g_node_logs_group[d][k] == id) count[d]++;
        end else if (reqs[id].chan < NumDomains) begin
          for (int k = 0; k < g_node_logs_unicast[d].size(); k++)
          if (g_node_logs_unicast[d][k] == id) count[d]++;
        end
        if (!reqs[id].mask[d] && count[d] != 0)
          fail($sformatf("request %0d applied by non-member %0d", id, d));
        if (reqs[id].mask[d] && reqs[id].done && !reqs[id].link_error &&
            reqs[id].op == OP_WRITE && count[d] != 1)
          fail($sformatf("request %0d applied %0d times by member %0d", id, count[d], d));
        if (reqs[id].mask[d] && count[d] > 1)
          fail($sformatf("request %0d applied %0d times by %0d", id, count[d], d));
        if (reqs[id].must_fail && count[d] != 0)
          fail($sformatf("request %0d applied although it was never to be sent", id));
      end
    end
    for (int d = 0; d < NumDomains; d++) begin
      last = -1;
      for (int k = 0; k < g_node_logs_group[d].size(); k++) begin
        if (g_node_logs_group[d][k] <= last)
          fail($sformatf(
               "member %0d applied group request %0d after %0d", d, g_node_logs_group[d][k], last));
        last = g_node_logs_group[d][k];
      end
    end
  endtask

  // The group completions from index start on, one per request in the given
  // order, with its opcode, and link_error for the first failing of them
  function automatic void check_group_order(int order[$], int failing, int start);
    string want;
    string seen;
    bit    wrong;
    bit    link_error;
    want  = "";
    seen  = "";
    wrong = group_cpls.size() - start != order.size();
    foreach (order[k]) begin
      link_error = k < failing;
      want = {want, " ", op_name(reqs[order[k]].op), link_error ? "!" : ""};
      if (start + k >= group_cpls.size()) continue;
      if (group_cpls[start+k].op != reqs[order[k]].op ||
          group_cpls[start+k].link_error != link_error)
        wrong = 1;
    end
    for (int k = start; k < group_cpls.size(); k++)
      seen = {seen, " ", op_name(group_cpls[k].op), group_cpls[k].link_error ? "!" : ""};
    if (wrong) fail($sformatf("group completions%s, expected%s (! is link_error)", seen, want));
  endfunction

  // Requests behind a failed window complete in order and are never sent,
  // the later ones are, and one GSYNC takes the seq after the unsent ones
  function automatic void check_unsent(int ids[$], int unsent[$], int later[$], int start,
                                       int gsync_base, int gwrite_base,
                                       logic [SeqW-1:0] seq_after, string cause,
                                       int link_error_pulses);
    int order[$];
    order = ids;
    foreach (unsent[i]) order.push_back(unsent[i]);
    foreach (later[i]) order.push_back(later[i]);
    check_group_order(order, ids.size() + unsent.size(), start);
    foreach (unsent[i]) begin
      if (group_sent(unsent[i])) fail($sformatf("request %0d was sent", unsent[i]));
    end
    expect_equal("READ packets sent", reads_sent, 0);
    expect_equal("GWRITEs sent", gwrite_new, gwrite_base + WindowDepth + later.size());
    expect_equal($sformatf("GSYNC after the %s", cause), gsync_new, gsync_base + 1);
    expect_equal("seq of that GSYNC", int'(last_gsync_seq),
                 int'(seq_after + SeqW'(unsent.size())));
    expect_equal("group link error pulses", group_link_errors, link_error_pulses);
  endfunction

  function automatic bit group_sent(int id);
    foreach (group_sent_ids[i]) if (group_sent_ids[i] == id) return 1;
    return 0;
  endfunction

  function automatic void collect_logs();
    g_node_logs_group[0]   = g_node[0].u_node.group_log;
    g_node_logs_group[1]   = g_node[1].u_node.group_log;
    g_node_logs_group[2]   = g_node[2].u_node.group_log;
    g_node_logs_group[3]   = g_node[3].u_node.group_log;
    g_node_logs_unicast[0] = g_node[0].u_node.unicast_log;
    g_node_logs_unicast[1] = g_node[1].u_node.unicast_log;
    g_node_logs_unicast[2] = g_node[2].u_node.unicast_log;
    g_node_logs_unicast[3] = g_node[3].u_node.unicast_log;
    if (g_node[0].u_node.data_errors + g_node[1].u_node.data_errors +
        g_node[2].u_node.data_errors + g_node[3].u_node.data_errors != 0)
      fail("a node applied payload words out of place");
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  string  test;
  int    move;
  int    return_mask;
  int    victim;
  int    ids[$];

  initial begin
    int masks[$];
    int first;
    int rate;
    int delay;
    longint deadline;
    int unsent[$];
    int later[$];
    int start;
    int gsync_base;
    int gwrite_base;
    int spare;
    int members;
    logic [SeqW-1:0] seq_after;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("move=%d", move)) move = 16;
    if (!$value$plusargs("victim=%d", victim)) victim = 3;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("mask=%d", return_mask)) return_mask = 4'b1011;
    status_period = 0;
    void'($value$plusargs("status_period=%d", status_period));
    beat_gaps = $test$plusargs("beat_gaps");
    errors = 0;
    cycle = 0;
    flips = 0;
    fault_ops = '0;
    for (int k = 0; k < NumLinks; k++) begin
      fault_rate[k] = 0;
      shot_mask[k]  = 0;
      for (int o = 0; o < 16; o++) shot_count[k][o] = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      beat[c]  = 0;
      shown[c] = -1;
    end
    returned = 0;
    chan_host_req_valid = '0;
    chan_host_req_last = '0;
    chan_host_req_data = '0;
    dom_pwr_on = '1;
    host_cfg = '0;
    host_cfg.attempt_limit = 4'd15;
    host_cfg.response_timeout = 16'd400;
    may_fail_group = 0;
    offer_in_reset = 0;
    first_valid = '0;
    sim_edges = 0;
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    case (test)
      // Groups of two to four members, with unicast traffic beside them
      "basic": begin
        masks = '{4'b0011, 4'b0101, 4'b0111, 4'b1010, 4'b1100, 4'b1111, 4'b1110};
        random_traffic(120, masks, 1'b1);
        drain();
      end

      // GSYNC only where a mask names a domain outside the synchronized mask
      "mask": begin
        void'(group_write(4'b1111, 2, 'h10));
        drain();
        expect_equal("GSYNC after reset", gsync_new, 1);
        void'(group_write(4'b0011, 2, 'h10));
        void'(group_write(4'b0001 | 4'b0010, 1, 'h12));
        drain();
        expect_equal("GSYNC for a mask that drops members", gsync_new, 1);
        void'(group_write(4'b0111, 3, 'h20));
        drain();
        expect_equal("GSYNC for a member named again", gsync_new, 2);
        void'(group_write(4'b0110, 3, 'h20));
        void'(group_write(4'b1001, 3, 'h20));
        drain();
        expect_equal("GSYNC for a new member", gsync_new, 3);
        void'(group_write(4'b1001, 1, 'h30));
        drain();
        expect_equal("GSYNC count at the end", gsync_new, 3);
      end

      // Random CRC errors on every link, requests and responses
      "crc": begin
        fault_ops = '1;
        for (int k = 0; k < NumLinks; k++) fault_rate[k] = rate;
        masks = '{4'b0011, 4'b0111, 4'b1111, 4'b1100, 4'b1010};
        random_traffic(150, masks, 1'b1);
        drain();
        if (flips == 0) fail("no fault was injected");
      end

      // One corrupted packet of each kind on each link
      "crc_each": begin
        for (int k = 0; k < NumLinks; k++) begin
          shot_count[k][OP_GSYNC]  = 1;
          shot_count[k][OP_GWRITE] = 2;
          shot_count[k][OP_STATUS] = 2;
          shot_count[k][OP_NACK]   = 1;
        end
        random_traffic(60, '{4'b1111, 4'b0111, 4'b1011}, 1'b0);
        drain();
        for (int k = 0; k < NumLinks; k++) begin
          if (k < NumLinks - 1 && shot_count[k][OP_GSYNC] != 0)
            fail($sformatf("GSYNC on link %0d never corrupted", k));
        end
      end

      // Lost responses: every STATUS and NACK at a high rate on the return link
      "lost": begin
        fault_ops[OP_STATUS] = 1'b1;
        fault_ops[OP_NACK] = 1'b1;
        fault_rate[ReturnLink] = 3000;
        host_cfg.response_timeout = 16'd150;
        random_traffic(80, '{4'b1111, 4'b0011, 4'b1100}, 1'b0);
        drain();
      end

      // Attempt limit: the link into one member drops group packets for a while
      "attempt": begin
        host_cfg.attempt_limit = 4'd3;
        host_cfg.response_timeout = 16'd120;
        void'(group_write(4'b1111, 2, 'h10));
        drain();
        may_fail_group = 1;
        shot_count[victim][OP_GWRITE] = 1000;
        shot_count[victim][OP_GSYNC] = 1000;
        for (int i = 0; i < 4; i++) void'(group_write(4'b1111, 2, 'h10 + i));
        drain();
        shot_count[victim][OP_GWRITE] = 0;
        shot_count[victim][OP_GSYNC]  = 0;
        if (group_link_errors < 1) fail("no group link error");
        for (int i = 1; i <= 4; i++) begin
          if (!reqs[i].link_error) fail($sformatf("request %0d did not fail", i));
        end
        may_fail_group = 0;
        first = gsync_new;
        for (int i = 0; i < 6; i++) void'(group_write(4'b1111, 3, 'h40));
        drain();
        expect_equal("GSYNC after the group failure", gsync_new, first + 1);
        expect_equal("unicast link errors", unicast_link_errors, 0);
      end

      // A member loses power with group writes outstanding and returns
      "power": begin
        void'(group_write(4'b1111, 2, 'h10));
        drain();
        may_fail_group = 1;
        for (int i = 0; i < 6; i++) void'(group_write(4'b1111, 8, 'h20));
        wait_cycles(12);
        dom_pwr_on[victim] = 1'b0;
        drain();
        // a request naming the powered-down member fails without being sent
        first = group_write(4'b1111, 2, 'h30);
        reqs[first].must_fail = 1;
        // the others still work as a smaller group
        ids.delete();
        for (int i = 0; i < 4; i++) ids.push_back(group_write(4'b1111 & ~(1 << victim), 2, 'h40));
        drain();
        foreach (ids[i]) if (reqs[ids[i]].link_error) fail("smaller group failed");
        expect_equal("group link errors", group_link_errors, 0);
        expect_equal("power failure pulses", power_fails, 0);
        dom_pwr_on[victim] = 1'b1;
        may_fail_group = 0;
        first = gsync_new;
        for (int i = 0; i < 4; i++) void'(group_write(4'b1111, 2, 'h50));
        drain();
        expect_equal("GSYNC after power returned", gsync_new, first + 1);
      end

      // The last member powers down under a group packet on its way to it
      "return": begin
        void'(group_write(return_mask, 2, 'h10));
        drain();
        may_fail_group = 1;
        for (int i = 0; i < 6; i++) void'(group_write(return_mask, 16, 'h20));
        do
        @(posedge clk);
        while (!(link_raw[2].valid && link_raw[2].sop && is_group_op(
            pkt_op_e'(link_raw[2].data[23:20])
        )));
        @(negedge clk);
        dom_pwr_on[3] = 1'b0;
        drain();
        if (returned == 0) fail("no group packet came back to the host");
        expect_equal("group link errors", group_link_errors, 0);
        dom_pwr_on[3]  = 1'b1;
        may_fail_group = 0;
        for (int i = 0; i < 3; i++) void'(group_write(return_mask, 2, 'h30));
        drain();
      end

      // BR-1: a held acknowledgement of an earlier group after the space moved
      "br1": begin
        void'(group_write(4'b1100, 2, 'h10));
        for (int i = 0; i < 5; i++) void'(group_write(4'b1100, 3, 'h20));
        drain();
        // {0,1} takes its GSYNC and move-1 writes
        for (int i = 0; i < move - 1; i++) void'(group_write(4'b0011, 1, 'h30));
        drain();
        // {2,3} again, with its GSYNC corrupted on the link into the victim
        shot_count[victim][OP_GSYNC] = 1;
        first = gsync_new;
        ids.delete();
        for (int i = 0; i < 8; i++) ids.push_back(group_write(4'b1100, 2, 'h40 + i));
        drain();
        if (shot_count[victim][OP_GSYNC] != 0) fail("GSYNC was not corrupted");
        expect_equal("GSYNC for the returning group", gsync_new, first + 1);
        foreach (ids[i]) begin
          if (reqs[ids[i]].link_error) fail($sformatf("request %0d failed", ids[i]));
        end
      end

      // G-2: a GSYNC to member 0 is still on its way when member 0 loses
      // power, and a second group moves the space to 15 before member 0 is
      // named again. The held copy is taken within the response timeout.
      "g2": begin
        host_cfg.response_timeout = 16'd400;
        g_node[0].u_node.hold_limit = 350;
        g_node[0].u_node.hold_gsync = 1;
        first = group_write(4'b0001, 1, 'h10);
        reqs[first].may_fail = 1;
        while (!g_node[0].u_node.held) @(posedge clk);
        @(negedge clk);
        dom_pwr_on[0] = 1'b0;
        wait_cycles(20);
        @(negedge clk);
        dom_pwr_on[0] = 1'b1;
        // seq 1 went to the failed request, {1,2} takes GSYNC 2 and 3 to 14
        ids.delete();
        for (int i = 0; i < 12; i++) ids.push_back(group_write(4'b0110, 1, 'h20 + i));
        ids.push_back(group_write(4'b0001, 2, 'h40));
        ids.push_back(group_write(4'b0001, 2, 'h44));
        drain();
        if (!reqs[first].link_error) fail("request under the power loss did not fail");
        foreach (ids[i]) begin
          if (reqs[ids[i]].link_error) fail($sformatf("request %0d failed", ids[i]));
        end
        expect_equal("held GSYNC taken", int'(g_node[0].u_node.held), 0);
        expect_equal("last group seq", int'(next_group_seq), 2);
      end

      // Member codes: the completion takes the most severe
      "codes": begin
        void'(group_write(4'b1111, 1, 'h10));
        drain();
        ids.delete();
        for (int d = 0; d < NumDomains; d++) begin
          ids.push_back(group_write(4'b1111, 2, RefuseBase + 16 * d));
          drain();
          ids.push_back(group_write(4'b0011, 2, RefuseBase + 16 * d + 4));
          drain();
        end
        ids.push_back(group_write(4'b0110, 16, RefuseBase + 16 + 8));
        drain();
        foreach (ids[i]) begin
          expect_equal($sformatf("code of request %0d", ids[i]), int'(reqs[ids[i]].code),
                       int'(expected_code(ids[i])));
        end
      end

      // Reset under traffic, then requests in the first cycle after it
      "reset": begin
        masks = '{4'b1111, 4'b0011, 4'b1100};
        random_traffic(20, masks, 1'b1);
        wait_cycles($urandom_range(200, 20));
        reset_begin();
        for (int c = 0; c < NumChannels; c++) begin
          foreach (pending[c][i]) reqs[pending[c][i]].abandoned = 1;
          pending[c].delete();
        end
        reset_end(3);
        wait_cycles(60);
        reset_begin();
        ids.delete();
        offer_in_reset = 1;
        ids.push_back(group_write(4'b0110, 3, 'h60));
        ids.push_back(add(1, 2, OP_WRITE, 2, 'h60));
        reset_end(2);
        wait_cycles(2);
        offer_in_reset = 0;
        random_traffic(20, masks, 1'b1);
        drain();
        foreach (ids[i]) begin
          if (!first_valid[reqs[ids[i]].chan])
            fail($sformatf("request %0d not offered in the first cycle after reset", ids[i]));
          if (reqs[ids[i]].link_error) fail("request after reset failed");
        end
      end

      // A request to a powered-down domain offered through reset is taken in the
      // second cycle after it, and again when offered to an idle builder
      "first_take": begin
        reset_begin();
        dom_pwr_on[2] = 1'b0;
        offer_in_reset = 1;
        first = add(2, 1 << 2, OP_WRITE, 2, 'h60);
        reqs[first].must_fail = 1;
        reset_end(2);
        wait_cycles(2);
        offer_in_reset = 0;
        drain();
        if (!first_valid[2]) fail("request not offered in the first cycle after reset");
        delay = int'(reqs[first].t_take - first_cycle_after_reset);
        expect_equal("cycle of beat 0 after reset", delay, 1);
        first = add(2, 1 << 2, OP_WRITE, 2, 'h60);
        reqs[first].must_fail = 1;
        drain();
        // Offered at a falling edge, so the count starts one edge early
        delay = int'(reqs[first].t_take - reqs[first].t_present) - 1;
        expect_equal("cycle of beat 0 at an idle builder", delay, 1);
        dom_pwr_on[2] = 1'b1;
        ids.delete();
        for (int i = 0; i < 4; i++) ids.push_back(add(2, 1 << 2, OP_WRITE, 2, 'h70));
        drain();
        foreach (ids[i]) if (reqs[ids[i]].link_error) fail("request after power returned failed");
      end

      // The safety-test control corrupts one group request of the armed mask
      "inject": begin
        void'(group_write(4'b0111, 1, 'h10));
        drain();
        host_cfg.inject_op  = OP_GWRITE;
        host_cfg.inject_dst = 4'b1111;
        host_cfg.inject_arm = 1'b1;
        for (int i = 0; i < 4; i++) void'(group_write(4'b0111, 2, 'h20));
        drain();
        expect_equal("corruptions for another mask", inject_bad, 0);
        expect_equal("done pulses for another mask", inject_done, 0);
        host_cfg.inject_dst = 4'b0111;
        for (int i = 0; i < 4; i++) void'(group_write(4'b0111, 2, 'h30));
        drain();
        host_cfg.inject_arm = 1'b0;
        wait_cycles(2);
        expect_equal("corrupted group requests", inject_bad, 1);
        expect_equal("done pulses", inject_done, 1);
        host_cfg.inject_op  = OP_GSYNC;
        host_cfg.inject_dst = 4'b1011;
        host_cfg.inject_arm = 1'b1;
        for (int i = 0; i < 2; i++) void'(group_write(4'b1011, 2, 'h40));
        drain();
        host_cfg.inject_arm = 1'b0;
        expect_equal("corrupted GSYNC", inject_bad, 2);
        expect_equal("done pulses", inject_done, 2);
      end

      // A READ and an empty mask are failed without a send, and a mask of
      // one member is sent and applied by that member alone
      "reject": begin
        void'(group_write(4'b0011, 1, 'h10));
        first = add(GroupChannel, 4'b0011, OP_READ, 1, 'h10);
        reqs[first].must_fail = 1;
        ids.delete();
        ids.push_back(group_write(4'b0100, 2, 'h10));
        first = group_write(4'b0000, 2, 'h10);
        reqs[first].must_fail = 1;
        void'(group_write(4'b0011, 1, 'h10));
        drain();
        expect_equal("GWRITEs sent", gwrite_new, 3);
        expect_equal("GSYNC sent", gsync_new, 3);
        if (reqs[ids[0]].link_error) fail("one-member write failed");
      end

      // Requests that may not be sent, offered while the group window fails
      // its entries: they are taken at once and complete behind them. Every
      // failed WRITE completes alike, so READs are placed between them to make
      // the order visible.
      "unsent_behind_fail": begin
        host_cfg.response_timeout = 16'd1000;
        void'(group_write(4'b1111, 1, 'h10));
        drain();

        // Power loss of the victim, every STATUS lost, the requests waiting behind a full window
        start = group_cpls.size();
        gsync_base = gsync_new;
        gwrite_base = gwrite_new;
        shot_count[ReturnLink][OP_STATUS] = 1000;
        ids.delete();
        unsent.delete();
        later.delete();
        for (int i = 0; i < WindowDepth; i++) ids.push_back(group_write(4'b1111, 4, 'h20 + 4 * i));
        unsent.push_back(group_write(1 << victim, 2, 'h30));
        unsent.push_back(add(GroupChannel, 4'b1111, OP_READ, 1, 'h30));
        unsent.push_back(group_write(4'b0000, 2, 'h34));
        unsent.push_back(add(GroupChannel, 4'b0011, OP_READ, 2, 'h34));
        members = 4'b1111 & ~(1 << victim);
        for (int i = 0; i < 3; i++) later.push_back(group_write(members, 2, 'h40 + 2 * i));
        foreach (ids[i]) reqs[ids[i]].may_fail = 1;
        foreach (unsent[i]) reqs[unsent[i]].must_fail = 1;
        while (gwrite_new < gwrite_base + WindowDepth) @(posedge clk);
        wait_cycles(20);
        seq_after = next_group_seq;
        foreach (ids[i]) if (reqs[ids[i]].done) fail("a write completed before the power loss");
        if (reqs[unsent[0]].t_present < 0) fail("the write to the victim was not offered in time");
        @(negedge clk);
        dom_pwr_on[victim] = 1'b0;
        while (!reqs[unsent[unsent.size()-1]].done) @(posedge clk);
        shot_count[ReturnLink][OP_STATUS] = 0;
        drain();

        if (reqs[unsent[0]].t_take > reqs[ids[WindowDepth-1]].t_done)
          fail("the write to the victim was taken only after the window had failed");
        check_unsent(ids, unsent, later, start, gsync_base, gwrite_base, seq_after, "power loss", 0);
        dom_pwr_on[victim] = 1'b1;

        // Attempt limit on the link into the victim, a spare domain powered
        // down and the requests offered after the first entry has failed
        spare = (victim + 2) % NumDomains;
        members = 4'b1111 & ~(1 << spare);
        dom_pwr_on[spare] = 1'b0;
        host_cfg.attempt_limit = 4'd3;
        host_cfg.response_timeout = 16'd120;
        void'(group_write(members, 1, 'h50));
        drain();

        start = group_cpls.size();
        gsync_base = gsync_new;
        gwrite_base = gwrite_new;
        shot_count[victim][OP_GWRITE] = 1000;
        shot_count[victim][OP_GSYNC] = 1000;
        ids.delete();
        unsent.delete();
        later.delete();
        for (int i = 0; i < WindowDepth; i++) ids.push_back(group_write(members, 2, 'h60 + 2 * i));
        foreach (ids[i]) reqs[ids[i]].may_fail = 1;
        while (gwrite_new < gwrite_base + WindowDepth) @(posedge clk);
        seq_after = next_group_seq;
        do @(posedge clk); while (!host_chan_cpl_valid[GroupChannel]);
        shot_count[victim][OP_GWRITE] = 0;
        shot_count[victim][OP_GSYNC] = 0;
        unsent.push_back(add(GroupChannel, members, OP_READ, 1, 'h60));
        unsent.push_back(group_write(1 << spare, 2, 'h70));
        unsent.push_back(add(GroupChannel, 4'b1111, OP_READ, 1, 'h70));
        unsent.push_back(group_write(4'b1111, 2, 'h74));
        for (int i = 0; i < 3; i++) later.push_back(group_write(members, 2, 'h78 + 2 * i));
        foreach (unsent[i]) reqs[unsent[i]].must_fail = 1;
        drain();

        if (reqs[unsent[0]].t_present >= reqs[ids[WindowDepth-1]].t_done)
          fail("the READ was offered after the window had failed");
        check_unsent(ids, unsent, later, start, gsync_base, gwrite_base, seq_after,
                     "group failure", 1);

        // Every domain back, one GSYNC and ordinary writes
        dom_pwr_on[spare] = 1'b1;
        gsync_base = gsync_new;
        for (int i = 0; i < 3; i++) void'(group_write(4'b1111, 2, 'h80 + 2 * i));
        drain();
        expect_equal("GSYNC after every domain returned", gsync_new, gsync_base + 1);
        expect_equal("power failure pulses", power_fails, 0);
      end

      // Masks of one member under CRC errors on the link into that member
      // and on the return link, with unicast traffic beside them
      "single": begin
        fault_ops[OP_GWRITE] = 1'b1;
        fault_ops[OP_GSYNC]  = 1'b1;
        fault_ops[OP_STATUS] = 1'b1;
        fault_ops[OP_NACK]   = 1'b1;
        for (int d = 0; d < NumDomains; d++) begin
          for (int k = 0; k < NumLinks; k++) fault_rate[k] = 0;
          void'(group_write(1 << d, 2, 'h10));
          drain();
          fault_rate[d] = rate;
          fault_rate[ReturnLink] = rate;
          first = gsync_new;
          random_traffic(25, '{1 << d}, 1'b1);
          drain();
          expect_equal($sformatf("GSYNC for member %0d alone", d), gsync_new, first);
        end
        for (int k = 0; k < NumLinks; k++) fault_rate[k] = rate;
        random_traffic(40, '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0110, 4'b1111}, 1'b1);
        drain();
        if (flips == 0) fail("no fault was injected");
        expect_equal("group packets back at the host", returned, 0);
      end

      default: fail($sformatf("unknown test %s", test));
    endcase

    collect_logs();
    check_delivery();
    foreach (reqs[i]) begin
      if (!reqs[i].done && !reqs[i].abandoned) fail($sformatf("request %0d never completed", i));
    end
    expect_equal("undeliverable pulses", undeliverable, 0);
    if (!host_sched_group_idle) fail("group idle low at the end");
    if (host_sched_idle != '1 && dom_pwr_on == '1) fail("idle low at the end");
    $display("test %s: %0d requests, %0d new GWRITE, %0d GSYNC, %0d resends, %0d flips", test,
             reqs.size(), gwrite_new, gsync_new, group_resends, flips);
    finish_test();
  end

  `include "tb_ring_channels.svh"

endmodule
