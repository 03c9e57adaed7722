// =============================================================================
// tb_ring.sv
// Ring unit testbench with protocol reference and checks
// =============================================================================

module tb_ring;
  import jlb_pkg::*;
  import tb_ring_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam longint DefaultMaxCycles = 600000;
  localparam int PowerFailBound = 100;  // cycles from dom_pwr_on low to every failure
  localparam int InjectBound = 6000;  // cycles from inject_arm to inject_done_p
  localparam int StatusPeriod = 600;
  localparam int DrainLimit = 200000;
  localparam int IdleSlack = 8;
  localparam int StatusBound = 300;  // cycles from an applied WRITE to its STATUS header
  localparam int QueueSlots = 4;
  localparam int DecideSlack = 8;  // cycles from a request trailer to its decision, at most
  localparam int ClaimLimit = 40;  // cycles from a request trailer to its register read, at most
  localparam int FillLimit = 2000;  // cycles for the held transmit queue to fill
  localparam int HoldTimeouts = 3;  // response timeouts with the full queue held

  `include "tb_ring_clock.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic   rst_async_n;
  logic   rst_hold_n;
  bit     release_req;
  bit     in_reset;
  int     reset_count;
  longint max_cycles;

  assign rst_n = rst_async_n & rst_hold_n;

  // ===========================================================================
  // Host, nodes, endpoint links and register models
  // ===========================================================================

  logic [NumDomains-1:0] dom_pwr_on_q;
  logic                  inject_armed;

  `include "tb_ring_host.svh"
  `include "tb_ring_nodes.svh"
  `include "tb_ring_links.svh"

  always_comb begin
    regs_host_cfg = host_cfg;
    regs_host_cfg.inject_arm = inject_armed;
  end

  `include "tb_ring_models.svh"

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  // Traffic knobs
  int                     wr_pct;
  int                     wlen_min;
  int                     wlen_max;
  int                     rlen_min;
  int                     rlen_max;
  int                     gap_pct;
  int                     beat_gap_pct;
  int                     addr_base;
  int                     addr_span;
  bit                     allow_link_error;
  longint                 starve_bound;
  bit                     verbose;
  bit                     trace_links;
  bit                     directed_in_reset;

  // Requests
  req_t                   reqs                  [          $];
  int                     chan_cur              [NumChannels];
  int                     chan_beat             [NumChannels];
  bit                     chan_shown            [NumChannels];
  int                     chan_quota            [NumChannels];
  int                     chan_out              [NumChannels] [         $];
  int                     chan_directed         [NumChannels] [         $];
  bit                     ext_enable;
  bit                     dst_pause             [ NumDomains];
  bit                     dst_may_fail          [ NumDomains];
  bit                     dst_must_fail         [ NumDomains];
  bit                     dst_must_error        [ NumDomains];
  int                     dst_order_count       [ NumDomains];
  int                     dst_last_applied      [ NumDomains];

  // Endpoint observation
  int                     wr_count              [ NumDomains];
  int                     wr_first_addr         [ NumDomains];
  logic       [RingW-1:0] wr_words              [ NumDomains] [MaxPayload];
  bit                     rd_wait               [ NumDomains];
  int                     rd_wait_addr          [ NumDomains];
  int                     rd_wait_len           [ NumDomains];
  int                     rd_wait_applied       [ NumDomains];
  longint                 rd_wait_time          [ NumDomains];
  read_exec_t             read_log              [ NumDomains] [         $];
  logic       [RingW-1:0] status_expect         [ NumDomains] [         $];

  // Link monitors
  bit                     mon_in_pkt            [ NumStreams];
  bit                     mon_gap               [ NumStreams];
  int                     mon_words             [ NumStreams];
  logic       [ CrcW-1:0] mon_crc               [ NumStreams];
  packet_t                mon_pkt               [ NumStreams];
  logic       [RingW-1:0] mon_last              [ NumStreams];
  bit                     mon_armed_at_sop;
  longint                 busy_cycles           [ NumStreams];
  longint                 measure_cycles;
  bit                     measure_on;
  longint                 last_eop_cycle        [ NumStreams];
  longint                 min_gap               [ NumStreams];

  // Sequence rules at the host output
  bit                     need_sync             [ NumDomains];
  int                     idle_run              [ NumDomains];
  logic       [     19:0] send_key              [ NumDomains] [        16];
  int                     send_count            [ NumDomains] [        16];
  bit                     sync_open             [ NumDomains];
  logic       [ SeqW-1:0] sync_seq              [ NumDomains];

  // Counters
  int                     errors;
  int                     max_print = 30;
  string                  first_error;
  int                     undeliverable_pulses;
  int                     undeliverable_seen;
  int                     link_error_pulses     [ NumDomains];
  int                     power_fail_pulses     [ NumDomains];
  int                     link_error_dst        [ NumDomains];
  bit                     offer_q               [ NumDomains];
  int                     offer_checks;
  int                     inject_done_pulses;
  int                     inject_bad_sends;
  int                     inject_bad_id;
  logic       [      3:0] inject_bad_op;
  logic       [NodeW-1:0] inject_bad_dst;
  bit                     arm_request;
  int                     completions;
  int                     link_error_cpls;
  int                     fault_hits_op         [         16];
  int                     fault_hits_total;
  int                     fault_left            [   NumLinks];
  int                     status_reports        [ NumDomains];
  int                     power_outstanding;
  int                     sync_sent;
  int                     retries;
  logic       [ SeqW-1:0] ack_base              [ NumDomains];
  bit                     read_open             [ NumDomains];
  bit                     check_response_fields;
  bit                     resp_addr_flagged;
  longint                 status_due            [ NumDomains];
  logic       [ SeqW-1:0] read_seq              [ NumDomains];
  logic       [ SeqW-1:0] send_top              [ NumDomains];
  int                     write_open            [ NumDomains] [         $];

  // Transmit queue of one endpoint, counted from its link traffic
  typedef struct {
    longint          time_eop;
    logic [SeqW-1:0] seq;
    int              addr;
    bit              in_seq;
    bit              full;
    bit              room;
  } copy_t;

  // Copies and register reads of one READ, kept by its address
  typedef struct {
    logic [SeqW-1:0] seq;
    int              copies;
    int              runs;
    int              full;
    int              room;
  } read_count_t;

  bit                     queue_watch;
  int                     queue_dst;
  int                     queue_used;
  int                     queue_runs;
  int                     queue_peak;
  logic       [ SeqW-1:0] queue_expected;
  logic       [ SeqW-1:0] queue_exec_seq        [         $];
  bit                     queue_rx_in;
  logic       [ CrcW-1:0] queue_rx_crc;
  pkt_hdr_t               queue_rx_hdr;
  copy_t                  queue_copies_open     [         $];
  int                     queue_copies;
  int                     queue_drops;
  int                     queue_drops_in_seq;
  int                     queue_execs;
  int                     queue_held;
  bit                     queue_tx_rdata;
  copy_t                  queue_arrivals        [         $];
  read_count_t            queue_reads           [      int];

  // ===========================================================================
  // Error reporting
  // ===========================================================================

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= max_print) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Request generation
  // ===========================================================================

  function automatic int beats(int id);
    return (reqs[id].op == OP_WRITE) ? reqs[id].len + 1 : 1;
  endfunction

  function automatic logic [RingW-1:0] beat_data(int id, int beat);
    chan_cmd_t cmd;
    if (beat > 0) return reqs[id].data[beat-1];
    cmd = '0;
    cmd.dst = reqs[id].cmd_dst;
    cmd.op = reqs[id].op;
    cmd.len = LenW'(reqs[id].len);
    cmd.addr = RegAddrW'(reqs[id].addr);
    return RingW'(cmd);
  endfunction

  function automatic int new_request(int chan, pkt_op_e op, int dst, int len, int addr);
    req_t r;
    int   id;
    id = reqs.size();
    r.chan = chan;
    r.dst = dst;
    r.op = op;
    r.len = len;
    r.addr = addr;
    r.data = '0;
    for (int i = 0; i < len && op == OP_WRITE; i++) begin
      r.data[i] = payload_word(id, i, 8'($urandom));
    end
    // A domain channel ignores the dst of its command, so it gets noise there
    r.cmd_dst = (chan < NumDomains) ? NodeW'($urandom) : NodeW'(dst);
    r.t_present = 0;
    r.t_accept = 0;
    r.t_taken = 0;
    r.t_done = 0;
    r.fail_deadline = 0;
    r.accepted = 0;
    r.done = 0;
    r.link_error = 0;
    r.may_fail = 0;
    r.must_fail = 0;
    r.must_error = 0;
    r.abandoned = 0;
    r.flagged = 0;
    r.applied = 0;
    r.order = -1;
    r.sends = 0;
    r.seq = '0;
    r.acknowledged = 0;
    r.status_code = RESP_OK;
    reqs.push_back(r);
    return id;
  endfunction

  function automatic int random_request(int chan);
    int      dst;
    int      len;
    int      addr;
    int      free [$];
    pkt_op_e op;
    if (chan < NumDomains) begin
      if (dst_pause[chan]) return -1;
      dst = chan;
    end else begin
      for (int d = 0; d < NumDomains; d++) if (!dst_pause[d]) free.push_back(d);
      if (free.size() == 0) return -1;
      dst = free[$urandom_range(free.size()-1, 0)];
    end
    if (int'($urandom_range(99, 0)) < wr_pct) begin
      op  = OP_WRITE;
      len = int'($urandom_range(wlen_max, wlen_min));
    end else begin
      op  = OP_READ;
      len = int'($urandom_range(rlen_max, rlen_min));
    end
    addr = addr_base + int'($urandom_range(addr_span - 1, 0));
    if (addr + len > int'(RefusedBase)) addr = int'(RefusedBase) - len;
    return new_request(chan, op, dst, len, addr);
  endfunction

  function automatic void push_directed(int chan, pkt_op_e op, int dst, int len, int addr);
    int id;
    id = new_request(chan, op, dst, len, addr);
    chan_directed[chan].push_back(id);
  endfunction

  // ===========================================================================
  // Channel drivers
  // ===========================================================================

  function automatic void accept_beats();
    int id;
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_host_req_valid[c] && host_chan_req_ready[c]) begin
        id = chan_cur[c];
        if (id < 0) begin
          fail($sformatf("channel %0d: beat accepted with nothing presented", c));
          continue;
        end
        if (chan_beat[c] == 0) begin
          reqs[id].accepted = 1;
          reqs[id].t_accept = cycle;
          if (reqs[id].dst < NumDomains) begin
            reqs[id].order = dst_order_count[reqs[id].dst]++;
            reqs[id].may_fail = dst_may_fail[reqs[id].dst];
            reqs[id].must_fail = dst_must_fail[reqs[id].dst] || !dom_pwr_on[reqs[id].dst];
            reqs[id].must_error = dst_must_error[reqs[id].dst];
          end else begin
            reqs[id].must_fail = 1;
          end
          chan_out[c].push_back(id);
          note($sformatf(
               "accept id %0d chan %0d %s dst %0d len %0d addr %0h",
               id,
               c,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst,
               reqs[id].len,
               reqs[id].addr
               ));
        end
        chan_beat[c]++;
        chan_shown[c] = 0;
        if (chan_beat[c] == beats(id)) begin
          reqs[id].t_taken = cycle;
          chan_cur[c] = -1;
        end
      end
    end
  endfunction

  function automatic void drive_channels(bit running);
    int id;
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_cur[c] < 0) begin
        if (chan_directed[c].size() > 0 && (running || directed_in_reset)) begin
          id = chan_directed[c].pop_front();
          chan_cur[c] = id;
          chan_beat[c] = 0;
          chan_shown[c] = 0;
          reqs[id].t_present = cycle;
        end else if (running && chan_quota[c] > 0 && (c < NumDomains || (c == ExtChannel && ext_enable)) &&
                     int'($urandom_range(
                99, 0
            )) >= gap_pct) begin
          id = random_request(c);
          if (id >= 0) begin
            chan_quota[c]--;
            chan_cur[c] = id;
            chan_beat[c] = 0;
            chan_shown[c] = 0;
            reqs[id].t_present = cycle;
          end
        end
      end

      if (chan_cur[c] >= 0 && (chan_shown[c] || int'($urandom_range(99, 0)) >= beat_gap_pct)) begin
        id = chan_cur[c];
        chan_shown[c] = 1;
        chan_host_req_valid[c] <= 1'b1;
        chan_host_req_data[c]  <= beat_data(id, chan_beat[c]);
        chan_host_req_last[c]  <= (chan_beat[c] == beats(id) - 1);
      end else begin
        chan_host_req_valid[c] <= 1'b0;
        chan_host_req_last[c]  <= 1'b0;
        chan_host_req_data[c]  <= '0;
      end
    end
  endfunction

  // ===========================================================================
  // Completions against the reference
  // ===========================================================================

  // The data must come from an execution that no later WRITE to the destination preceded
  function automatic void check_read(int id, chan_cpl_t cpl);
    int    d;
    bit    executed;
    bit    matched;
    bit    late_match;
    bit    same;
    string seen;
    d = reqs[id].dst;
    executed = 0;
    matched = 0;
    late_match = 0;
    for (int i = read_log[d].size() - 1; i >= 0 && !matched; i--) begin
      if (read_log[d][i].exec_time < reqs[id].t_accept) break;
      if (read_log[d][i].addr == reqs[id].addr && read_log[d][i].len == reqs[id].len) begin
        executed = 1;
        same = 1;
        for (int w = 0; w < reqs[id].len; w++) begin
          if (read_log[d][i].data[w] !== cpl.rdata[w]) same = 0;
        end
        if (same && read_log[d][i].applied_before < reqs[id].order) matched = 1;
        else if (same) late_match = 1;
      end
    end
    seen = "";
    for (int w = 0; w < reqs[id].len; w++) seen = {seen, $sformatf(" %08h", cpl.rdata[w])};
    if (!executed) begin
      fail($sformatf(
           "READ id %0d dst %0d addr %0h len %0d completed but never executed",
           id,
           d,
           reqs[id].addr,
           reqs[id].len
           ));
    end else if (matched) begin
      return;
    end else if (late_match) begin
      fail($sformatf(
           "READ id %0d dst %0d addr %0h len %0d (order %0d) returned%s, read after a later WRITE was applied",
           id,
           d,
           reqs[id].addr,
           reqs[id].len,
           reqs[id].order,
           seen
           ));
    end else if (!matched) begin
      fail($sformatf(
           "READ id %0d dst %0d addr %0h len %0d data%s matches no execution",
           id,
           d,
           reqs[id].addr,
           reqs[id].len,
           seen
           ));
    end
  endfunction

  function automatic resp_code_e expected_code(int id);
    int last;
    last = reqs[id].addr + ((reqs[id].op == OP_WRITE) ? reqs[id].len - 1 : 0);
    if (reqs[id].addr >= RefusedBase || last >= RefusedBase) return RESP_BAD_ADDR;
    return RESP_OK;
  endfunction

  // A STATUS gives every WRITE it acknowledges the most severe code among them, so a WRITE
  // that shares its STATUS with a refused one completes with the refusal code
  function automatic void acknowledge_writes(int d, logic [SeqW-1:0] ack);
    int         group[$];
    int         distance;
    resp_code_e code;
    code = RESP_OK;
    while (write_open[d].size() > 0) begin
      distance = int'(SeqW'(ack - reqs[write_open[d][0]].seq));
      if (distance < 1 || distance > int'(WindowDepth)) break;
      group.push_back(write_open[d].pop_front());
      if (expected_code(group[$]) > code) code = expected_code(group[$]);
    end
    foreach (group[i]) begin
      reqs[group[i]].acknowledged = 1;
      reqs[group[i]].status_code  = code;
    end
  endfunction

  function automatic resp_code_e completion_code(int id);
    if (reqs[id].op == OP_WRITE && reqs[id].acknowledged) return reqs[id].status_code;
    return expected_code(id);
  endfunction

  function automatic void check_completions();
    int        id;
    chan_cpl_t cpl;
    for (int c = 0; c < NumChannels; c++) begin
      if (host_chan_cpl_valid[c] !== 1'b1) continue;
      if (chan_out[c].size() == 0) begin
        fail($sformatf("channel %0d: completion with no request outstanding", c));
        continue;
      end
      id = chan_out[c].pop_front();
      cpl = host_chan_cpl[c];
      reqs[id].done = 1;
      reqs[id].t_done = cycle;
      completions++;
      note($sformatf(
           "complete id %0d chan %0d %s link_error %0d code %0h",
           id,
           c,
           op_name(
               cpl.op
           ),
           cpl.link_error,
           cpl.code
           ));
      if (cpl.op != reqs[id].op) begin
        fail($sformatf(
             "channel %0d: completion op %s for %s request id %0d (order lost)",
             c,
             op_name(
                 cpl.op
             ),
             op_name(
                 reqs[id].op
             ),
             id
             ));
      end
      // Words past the data of a READ, and every word of anything else, are zero
      for (int w = 0; w < MaxReadLen; w++) begin
        if ((cpl.link_error || reqs[id].op != OP_READ || w >= reqs[id].len) &&
            cpl.rdata[w] !== '0) begin
          fail($sformatf("id %0d: completion rdata[%0d] is %08h, expected 0", id, w, cpl.rdata[w]));
          break;
        end
      end
      if (cpl.link_error) begin
        reqs[id].link_error = 1;
        link_error_cpls++;
        if (reqs[id].dst < NumDomains) link_error_dst[reqs[id].dst]++;
        if (cpl.code != RESP_OK) begin
          fail($sformatf("id %0d: link_error completion with code %0h", id, cpl.code));
        end
        if (!(reqs[id].may_fail || reqs[id].must_fail || reqs[id].must_error || allow_link_error)) begin
          fail($sformatf(
               "id %0d chan %0d %s dst %0d: unexpected link_error",
               id,
               c,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst
               ));
        end
      end else begin
        if (reqs[id].must_error) begin
          fail($sformatf(
               "id %0d %s dst %0d: completed without the link_error expected",
               id,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst
               ));
        end
        if (reqs[id].must_fail) begin
          fail($sformatf(
               "id %0d %s dst %0d: completed without link_error on a failing link",
               id,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst
               ));
        end
        if (reqs[id].op == OP_WRITE && reqs[id].applied != 1) begin
          fail($sformatf(
               "WRITE id %0d dst %0d completed OK but applied %0d times",
               id,
               reqs[id].dst,
               reqs[id].applied
               ));
        end
        if (reqs[id].op == OP_WRITE && !reqs[id].acknowledged) begin
          fail($sformatf(
               "WRITE id %0d dst %0d completed with no STATUS acknowledging it", id, reqs[id].dst));
        end
        if (cpl.code != completion_code(id)) begin
          fail($sformatf(
               "id %0d %s dst %0d addr %0h: code %0h, expected %0h",
               id,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst,
               reqs[id].addr,
               cpl.code,
               completion_code(
                   id
               )
               ));
        end
        if (reqs[id].op == OP_READ) check_read(id, cpl);
      end
    end
  endfunction

  // host_sched_idle may rise a few cycles of pipeline before the completion
  function automatic void check_idle();
    int id;
    bit busy;
    for (int d = 0; d < NumDomains; d++) begin
      busy = 0;
      // The external channel is left out because its completions wait in channel order
      for (int i = 0; i < chan_out[d].size(); i++) begin
        id = chan_out[d][i];
        if (reqs[id].t_taken > 0 && cycle - reqs[id].t_taken > longint'(IdleSlack)) busy = 1;
      end
      if (busy && host_sched_idle[d] === 1'b1) idle_run[d]++;
      else idle_run[d] = 0;
      if (idle_run[d] == IdleSlack) begin
        fail($sformatf(
             "host_sched_idle[%0d] high for %0d cycles with a request outstanding", d, IdleSlack));
      end
    end
  endfunction

  // A command beat shown on any channel keeps its destination busy from the
  // next cycle on, whether or not the builder takes it
  function automatic void check_idle_offer();
    bit offer[NumDomains];
    int id;
    for (int d = 0; d < NumDomains; d++) offer[d] = 0;
    for (int c = 0; c < NumChannels; c++) begin
      id = chan_cur[c];
      if (chan_host_req_valid[c] && id >= 0 && chan_beat[c] == 0 && reqs[id].dst < NumDomains)
        offer[reqs[id].dst] = 1;
    end
    for (int d = 0; d < NumDomains; d++) begin
      if (offer_q[d]) begin
        offer_checks++;
        if (host_sched_idle[d] !== 1'b0)
          fail($sformatf("host_sched_idle[%0d] high with a request offered to it", d));
      end
      offer_q[d] = offer[d];
    end
  endfunction

  // An applied WRITE makes a STATUS pending, which must leave the endpoint
  function automatic void check_status_due();
    pkt_hdr_t hdr;
    for (int d = 0; d < NumDomains; d++) begin
      hdr = pkt_hdr_t'(ep_node_tx_flit[d].data);
      if (!ep_rst_n[d]) status_due[d] = 0;
      else if (node_ep_tx_ready[d] && ep_node_tx_flit[d].valid && ep_node_tx_flit[d].sop &&
               hdr.op == OP_STATUS) begin
        status_due[d] = 0;
      end else if (status_due[d] > 0 && cycle - status_due[d] > longint'(StatusBound)) begin
        fail($sformatf(
             "endpoint %0d sent no STATUS within %0d cycles of an applied WRITE", d, StatusBound));
        status_due[d] = 0;
      end
    end
  endfunction

  function automatic void check_deadlines();
    int id;
    for (int c = 0; c < NumChannels; c++) begin
      for (int i = -1; i < chan_out[c].size(); i++) begin
        id = (i < 0) ? chan_cur[c] : chan_out[c][i];
        if (id < 0 || reqs[id].flagged) continue;
        if (cycle - reqs[id].t_present > starve_bound) begin
          reqs[id].flagged = 1;
          fail($sformatf(
               "id %0d chan %0d %s dst %0d: no completion %0d cycles after it was presented",
               id,
               c,
               op_name(
                   reqs[id].op
               ),
               reqs[id].dst,
               starve_bound
               ));
        end else if (reqs[id].fail_deadline > 0 && cycle > reqs[id].fail_deadline) begin
          reqs[id].flagged = 1;
          fail($sformatf(
               "id %0d dst %0d: not failed within %0d cycles of power-down",
               id,
               reqs[id].dst,
               PowerFailBound
               ));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Endpoint side: applied writes and executed reads
  // ===========================================================================

  function automatic void check_write(int d);
    int id;
    id = payload_id(wr_words[d][0]);
    if (id >= reqs.size() || reqs[id].op != OP_WRITE) begin
      fail($sformatf(
           "dst %0d: applied write %08h at %0h names no WRITE", d, wr_words[d][0], wr_first_addr[d]
           ));
      return;
    end
    if (reqs[id].dst != d) begin
      fail($sformatf("WRITE id %0d for dst %0d applied at dst %0d", id, reqs[id].dst, d));
    end
    if (reqs[id].len != wr_count[d] || reqs[id].addr != wr_first_addr[d]) begin
      fail($sformatf(
           "WRITE id %0d: applied %0d words at %0h, expected %0d at %0h",
           id,
           wr_count[d],
           wr_first_addr[d],
           reqs[id].len,
           reqs[id].addr
           ));
    end
    for (int i = 0; i < wr_count[d] && i < reqs[id].len; i++) begin
      if (wr_words[d][i] !== reqs[id].data[i]) begin
        fail($sformatf(
             "WRITE id %0d word %0d: applied %08h, expected %08h",
             id,
             i,
             wr_words[d][i],
             reqs[id].data[i]
             ));
      end
    end
    if (reqs[id].applied > 0) fail($sformatf("WRITE id %0d dst %0d applied twice", id, d));
    if (reqs[id].abandoned) fail($sformatf("WRITE id %0d from before reset applied after it", id));
    if (reqs[id].must_fail) fail($sformatf("WRITE id %0d applied through a failing link", id));
    if (!reqs[id].accepted) fail($sformatf("WRITE id %0d applied before the host accepted it", id));
    if (reqs[id].order <= dst_last_applied[d]) begin
      fail($sformatf(
           "dst %0d: WRITE id %0d (order %0d) applied after order %0d",
           d,
           id,
           reqs[id].order,
           dst_last_applied[d]
           ));
    end
    if (reqs[id].done && !reqs[id].link_error) begin
      fail($sformatf("WRITE id %0d applied after its completion", id));
    end
    dst_last_applied[d] = reqs[id].order;
    if (status_due[d] == 0) status_due[d] = cycle;
    reqs[id].applied++;
    note($sformatf("applied id %0d at dst %0d", id, d));
  endfunction

  function automatic void watch_endpoints();
    read_exec_t exec;
    for (int d = 0; d < NumDomains; d++) begin
      if (rd_wait[d]) begin
        exec.exec_time = rd_wait_time[d];
        exec.addr = rd_wait_addr[d];
        exec.len = rd_wait_len[d];
        exec.applied_before = rd_wait_applied[d];
        exec.data = ep_link_rd_data[d];
        read_log[d].push_back(exec);
        rd_wait[d] = 0;
      end

      if (node_ep_rx_flit[d].valid && node_ep_rx_flit[d].sop && !dom_pwr_on[d] && !dom_pwr_on_q[d])
      begin
        fail($sformatf("node %0d delivered a packet while its domain is powered down", d));
      end

      if (!ep_rst_n[d]) begin
        if (link_ep_wr_valid[d] === 1'b1 || link_ep_rd_valid[d] === 1'b1) begin
          fail($sformatf("dst %0d: register access while the endpoint is in reset", d));
        end
        wr_count[d] = 0;
        continue;
      end

      if (link_ep_wr_valid[d]) begin
        if (link_ep_wr_group[d]) fail($sformatf("dst %0d: group write without group traffic", d));
        if (wr_count[d] == 0) wr_first_addr[d] = int'(link_ep_wr_addr[d]);
        else if (int'(link_ep_wr_addr[d]) != wr_first_addr[d] + wr_count[d]) begin
          fail($sformatf(
               "dst %0d: write word %0d at %0h, expected %0h",
               d,
               wr_count[d],
               link_ep_wr_addr[d],
               wr_first_addr[d] + wr_count[d]
               ));
        end
        if (wr_count[d] < MaxPayload) wr_words[d][wr_count[d]] = link_ep_wr_data[d];
        wr_count[d]++;
        if (wr_count[d] > MaxPayload) fail($sformatf("dst %0d: write longer than 16 words", d));
        if (link_ep_wr_last[d]) begin
          check_write(d);
          wr_count[d] = 0;
        end
      end

      if (link_ep_rd_valid[d]) begin
        rd_wait[d] = 1;
        rd_wait_time[d] = cycle;
        rd_wait_addr[d] = int'(link_ep_rd_addr[d]);
        rd_wait_len[d] = int'(link_ep_rd_len[d]);
        rd_wait_applied[d] = dst_last_applied[d];
      end

    end
  endfunction

  // A slot is taken by every executed READ and freed when its RDATA header
  // leaves. A read at the register port belongs to the oldest copy waiting
  // with its address, and a copy that no read claims was dropped.
  // queue_held keeps each slot until its RDATA trailer leaves, because the
  // specification does not give the cycle in which a slot frees.
  function automatic void watch_queue();
    int       d;
    int       hit;
    int       addr;
    pkt_hdr_t hdr;
    copy_t    copy;
    bit       good;
    d = queue_dst;
    if (!queue_watch) return;

    // Copies at the endpoint
    if (node_ep_rx_flit[d].valid) begin
      if (node_ep_rx_flit[d].sop) begin
        queue_rx_in  = 1;
        queue_rx_crc = CrcInit;
        queue_rx_hdr = pkt_hdr_t'(node_ep_rx_flit[d].data);
      end
      if (!node_ep_rx_flit[d].eop) begin
        queue_rx_crc = crc16_step(queue_rx_crc, node_ep_rx_flit[d].data, RingW);
      end else if (queue_rx_in) begin
        queue_rx_in = 0;
        good = crc16_step(queue_rx_crc, node_ep_rx_flit[d].data, CrcW) ==
            node_ep_rx_flit[d].data[CrcW-1:0];
        if (!good || queue_rx_hdr.op != OP_READ) begin
          fail($sformatf("queue case: %s with CRC %s reached endpoint %0d", op_name(
                         queue_rx_hdr.op), good ? "good" : "bad", d));
        end
        copy.time_eop = cycle;
        copy.seq = queue_rx_hdr.seq;
        copy.addr = int'(queue_rx_hdr.addr);
        copy.in_seq = queue_rx_hdr.seq == queue_expected;
        copy.full = 1;
        queue_copies_open.push_back(copy);
        queue_copies++;

        // Room even if every copy still being decided takes a slot
        copy.room = queue_held + queue_arrivals.size() < QueueSlots;
        queue_arrivals.push_back(copy);
        if (!queue_reads.exists(copy.addr)) begin
          queue_reads[copy.addr] = '{seq: copy.seq, copies: 0, runs: 0, full: 0, room: 0};
        end else if (queue_reads[copy.addr].seq != copy.seq) begin
          fail($sformatf("READ copies at %0h carry seq %0d and %0d", copy.addr,
                         queue_reads[copy.addr].seq, copy.seq));
        end
        queue_reads[copy.addr].copies++;
      end
    end

    // RDATA leaves in the order its reads were executed
    hdr = pkt_hdr_t'(ep_node_tx_flit[d].data);
    if (node_ep_tx_ready[d] && ep_node_tx_flit[d].valid && ep_node_tx_flit[d].sop &&
        hdr.op != OP_STATUS) begin
      if (hdr.op != OP_RDATA || queue_exec_seq.size() == 0) begin
        fail($sformatf("queue case: %s seq %0d sent by endpoint %0d", op_name(hdr.op), hdr.seq, d
                       ));
      end else begin
        if (hdr.seq != queue_exec_seq[0]) begin
          fail($sformatf("RDATA seq %0d sent for the READ of seq %0d", hdr.seq, queue_exec_seq[0]));
        end
        void'(queue_exec_seq.pop_front());
        queue_used--;
        queue_tx_rdata = 1;
      end
    end
    if (node_ep_tx_ready[d] && ep_node_tx_flit[d].valid && ep_node_tx_flit[d].eop &&
        queue_tx_rdata) begin
      queue_tx_rdata = 0;
      queue_held--;
    end

    // Reads at the register port
    if (link_ep_rd_valid[d]) begin
      queue_execs++;
      queue_used++;
      queue_held++;
      addr = int'(link_ep_rd_addr[d]);
      if (queue_reads.exists(addr)) queue_reads[addr].runs++;
      hit = -1;
      for (int i = 0; i < queue_copies_open.size() && hit < 0; i++) begin
        if (queue_copies_open[i].addr == int'(link_ep_rd_addr[d])) hit = i;
      end
      if (hit < 0) begin
        fail($sformatf("endpoint %0d read %0h with no READ copy waiting", d, link_ep_rd_addr[d]));
      end else begin
        copy = queue_copies_open[hit];
        queue_copies_open.delete(hit);
        queue_exec_seq.push_back(copy.seq);
        if (copy.seq == queue_expected) queue_expected = copy.seq + 1'b1;
        else if (4'(copy.seq - queue_expected) < 4'd8) begin
          fail($sformatf("READ seq %0d executed with %0d expected", copy.seq, queue_expected));
        end
      end
    end

    if (queue_used == QueueSlots) queue_runs++;
    if (queue_used > queue_peak) queue_peak = queue_used;
    if (queue_used > QueueSlots) fail($sformatf("%0d RDATA waiting at endpoint %0d", queue_used, d));

    // A copy counts as dropped on a full queue when the queue was full over
    // every cycle in which it could be decided and no read claimed it
    for (int i = 0; i < queue_copies_open.size(); i++) begin
      if (cycle - queue_copies_open[i].time_eop < longint'(DecideSlack) &&
          queue_used != QueueSlots) begin
        queue_copies_open[i].full = 0;
      end
    end
    while (queue_copies_open.size() > 0 &&
           cycle - queue_copies_open[0].time_eop > longint'(ClaimLimit)) begin
      copy = queue_copies_open.pop_front();
      if (copy.full) begin
        queue_drops++;
        if (copy.in_seq) queue_drops_in_seq++;
      end
    end

    // The same decision window, counted for each READ
    for (int i = 0; i < queue_arrivals.size(); i++) begin
      if (queue_used != QueueSlots) queue_arrivals[i].full = 0;
    end
    while (queue_arrivals.size() > 0 &&
           cycle - queue_arrivals[0].time_eop >= longint'(DecideSlack) - 1) begin
      copy = queue_arrivals.pop_front();
      if (copy.full) queue_reads[copy.addr].full++;
      if (copy.room) queue_reads[copy.addr].room++;
    end
  endfunction

  // ===========================================================================
  // Link monitors
  // ===========================================================================

  function automatic void host_send_header(pkt_hdr_t hdr);
    int          d;
    logic [19:0] key;
    d = int'(hdr.dst);
    mon_armed_at_sop = inject_armed;
    if (d >= NumDomains || !is_request(hdr.op)) return;
    if (hdr.op == OP_SYNC) begin
      // A retry of a SYNC that was acknowledged while the retry was leaving opens nothing
      if (need_sync[d] || sync_open[d] || hdr.seq != sync_seq[d]) begin
        sync_open[d] = 1;
        sync_seq[d]  = hdr.seq;
        ack_base[d]  = hdr.seq;
      end
      need_sync[d] = 0;
      write_open[d].delete();
      sync_sent++;
      note($sformatf("SYNC seq %0d to %0d", hdr.seq, d));
    end else begin
      if (need_sync[d]) begin
        fail($sformatf("%s seq %0d to dst %0d sent without SYNC first", op_name(hdr.op), hdr.seq, d
             ));
        need_sync[d] = 0;
      end
      if (sync_open[d]) begin
        fail($sformatf(
             "%s seq %0d to dst %0d sent while SYNC seq %0d is outstanding",
             op_name(
                 hdr.op
             ),
             hdr.seq,
             d,
             sync_seq[d]
             ));
        sync_open[d] = 0;
      end
    end
    // Retries of one request keep its seq, and seq + 8 is sent only after seq has retired
    if (d < NumDomains) begin
      send_count[d][4'(hdr.seq+4'd8)] = 0;
      key = {hdr.op, hdr.len, hdr.addr};
      if (send_count[d][hdr.seq] > 0 && send_key[d][hdr.seq] == key) begin
        send_count[d][hdr.seq]++;
        retries++;
      end else begin
        send_key[d][hdr.seq]   = key;
        send_count[d][hdr.seq] = 1;
        // Only acknowledgements seen at the host move the base, so the span never exceeds
        // what the host itself holds
        if (hdr.op != OP_SYNC && int'(4'(hdr.seq - ack_base[d])) >= WindowDepth) begin
          fail($sformatf(
               "%s seq %0d to %0d sent first with acknowledgements only up to %0d",
               op_name(
                   hdr.op
               ),
               hdr.seq,
               d,
               ack_base[d]
               ));
        end
        send_top[d] = hdr.seq;
      end
      if (host_cfg.attempt_limit != 0 &&
          send_count[d][hdr.seq] > int'(host_cfg.attempt_limit)) begin
        fail($sformatf(
             "%s seq %0d to %0d sent %0d times, attempt limit %0d",
             op_name(
                 hdr.op
             ),
             hdr.seq,
             d,
             send_count[d][hdr.seq],
             host_cfg.attempt_limit
             ));
      end
    end

    // Nothing younger than an unanswered READ is sent, and only a first send opens one
    if (read_open[d] && int'(4'(hdr.seq - read_seq[d])) >= 1 &&
        int'(4'(hdr.seq - read_seq[d])) <= 7) begin
      fail($sformatf(
           "%s seq %0d to %0d sent while READ seq %0d waits for its RDATA",
           op_name(
               hdr.op
           ),
           hdr.seq,
           d,
           read_seq[d]
           ));
    end
    if (hdr.op == OP_READ && send_count[d][hdr.seq] == 1) begin
      read_open[d] = 1;
      read_seq[d]  = hdr.seq;
    end
    if (hdr.op == OP_SYNC) read_open[d] = 0;
  endfunction

  function automatic void host_send_done(packet_t pkt);
    int id;
    int d;
    d = int'(pkt.hdr.dst);
    if (pkt.hdr.src != HostNode) fail($sformatf("host sent src %0d", pkt.hdr.src));
    if (d >= NumDomains) fail($sformatf("host sent to dst %0d", d));
    if (!is_request(pkt.hdr.op)) fail($sformatf("host sent op %0h", pkt.hdr.op));
    if ((pkt.hdr.op == OP_WRITE && (pkt.hdr.len < 1 || int'(pkt.hdr.len) > MaxPayload)) ||
        (pkt.hdr.op == OP_READ && (pkt.hdr.len < 1 || int'(pkt.hdr.len) > MaxReadLen)) ||
        (pkt.hdr.op == OP_SYNC && pkt.hdr.len != 0)) begin
      fail($sformatf("host sent %s with len %0d", op_name(pkt.hdr.op), pkt.hdr.len));
    end
    if (pkt.words != packet_words(pkt.hdr)) begin
      fail($sformatf(
           "host sent %s of %0d words, header says %0d",
           op_name(
               pkt.hdr.op
           ),
           pkt.words,
           packet_words(
               pkt.hdr
           )
           ));
    end
    if (!pkt.crc_ok) begin
      inject_bad_sends++;
      inject_bad_id  = (pkt.hdr.op == OP_WRITE) ? payload_id(pkt.payload0) : -1;
      inject_bad_op  = pkt.hdr.op;
      inject_bad_dst = pkt.hdr.dst;
      if (!mon_armed_at_sop) begin
        fail($sformatf(
             "host sent %s to %0d with a bad CRC while injection was not armed",
             op_name(
                 pkt.hdr.op
             ),
             d
             ));
      end
    end
    if (pkt.hdr.op == OP_WRITE && pkt.words > 2) begin
      id = payload_id(pkt.payload0);
      if (id < reqs.size()) begin
        reqs[id].sends++;
        if (reqs[id].sends == 1 && d < NumDomains) begin
          reqs[id].seq = pkt.hdr.seq;
          write_open[d].push_back(id);
        end
        if (host_cfg.attempt_limit != 0 && reqs[id].sends > int'(host_cfg.attempt_limit)) begin
          fail($sformatf(
               "WRITE id %0d sent %0d times, attempt limit %0d",
               id,
               reqs[id].sends,
               host_cfg.attempt_limit
               ));
        end
      end else fail($sformatf("host sent a WRITE naming request %0d", id));
    end
  endfunction

  function automatic void host_receive_done(packet_t pkt);
    int d;
    logic [SeqW-1:0] acked;
    d = int'(pkt.hdr.src);
    // A returning group packet, or one whose header a fault made one, is
    // consumed without an undeliverable pulse
    if (pkt.hdr.dst != HostNode && is_group_op(pkt.hdr.op)) return;
    if (pkt.hdr.dst != HostNode) begin
      undeliverable_seen++;
      note($sformatf("undeliverable %s dst %0d back at the host", op_name(pkt.hdr.op), pkt.hdr.dst
           ));
      return;
    end
    if (!pkt.crc_ok || d >= NumDomains) return;
    if (check_response_fields && pkt.hdr.addr != 0 && !resp_addr_flagged) begin
      fail($sformatf(
           "%s from %0d carries addr %0h, responses carry 0", op_name(pkt.hdr.op), d, pkt.hdr.addr
           ));
      resp_addr_flagged = 1;
    end
    if (pkt.hdr.op == OP_RDATA && read_open[d] && pkt.hdr.seq == read_seq[d]) read_open[d] = 0;
    acked = (pkt.hdr.op == OP_RDATA) ? pkt.hdr.seq + 1'b1 : pkt.hdr.seq;
    if (4'(acked - ack_base[d]) >= 1 &&
        4'(acked - ack_base[d]) <= 4'(send_top[d] + 1'b1 - ack_base[d])) begin
      ack_base[d] = acked;
    end
    if (pkt.hdr.op == OP_STATUS) begin
      acknowledge_writes(d, pkt.hdr.seq);
      status_expect[d].push_back(pkt.payload0);
      note($sformatf(
           "good STATUS from %0d seq %0d word %08h code %0h",
           d,
           pkt.hdr.seq,
           pkt.payload0,
           pkt.trailer[31:16]
           ));
    end

    // The endpoint expects sync_seq + 1 only once it has taken the SYNC
    if ((pkt.hdr.op == OP_STATUS || pkt.hdr.op == OP_NACK) && sync_open[d] &&
        pkt.hdr.seq == sync_seq[d] + 1'b1) begin
      sync_open[d] = 0;
    end
  endfunction

  function automatic void monitor_stream(int k, ring_flit_t flit);
    packet_t pkt;
    if (measure_on && flit.valid) busy_cycles[k]++;
    // A request may stall on a late channel beat, a response never
    if (mon_in_pkt[k] && !flit.valid && !mon_gap[k]) begin
      mon_gap[k] = 1;
      if (beat_gap_pct == 0 || !is_request(mon_pkt[k].hdr.op)) begin
        fail($sformatf("stream %0d: gap inside a %s packet", k, op_name(mon_pkt[k].hdr.op)));
      end
    end
    if (!flit.valid) return;
    if (flit.sop) begin
      if (mon_in_pkt[k]) fail($sformatf("stream %0d: sop before eop", k));
      if (measure_on && last_eop_cycle[k] > 0 && cycle - last_eop_cycle[k] - 1 < min_gap[k]) begin
        min_gap[k] = cycle - last_eop_cycle[k] - 1;
      end
      mon_in_pkt[k] = 1;
      mon_gap[k] = 0;
      mon_words[k] = 0;
      mon_crc[k] = CrcInit;
      mon_pkt[k].hdr = pkt_hdr_t'(flit.data);
      mon_pkt[k].payload0 = '0;
      if (k == HostStream) host_send_header(mon_pkt[k].hdr);
    end else if (!mon_in_pkt[k]) begin
      fail($sformatf("stream %0d: word outside a packet", k));
      return;
    end
    if (mon_words[k] == 1) mon_pkt[k].payload0 = flit.data;
    if (!flit.eop) mon_crc[k] = crc16_step(mon_crc[k], flit.data, RingW);
    mon_words[k]++;
    if (flit.eop) begin
      if (flit.sop) fail($sformatf("stream %0d: one-word packet", k));
      mon_in_pkt[k] = 0;
      last_eop_cycle[k] = cycle;
      pkt = mon_pkt[k];
      pkt.words = mon_words[k];
      pkt.trailer = flit.data;
      pkt.crc_ok = crc16_step(mon_crc[k], flit.data, CrcW) == flit.data[CrcW-1:0];
      if (pkt.crc_ok && pkt.words != packet_words(pkt.hdr)) begin
        fail($sformatf(
             "stream %0d: %s with good CRC has %0d words, header says %0d",
             k,
             op_name(
                 pkt.hdr.op
             ),
             pkt.words,
             packet_words(
                 pkt.hdr
             )
             ));
      end
      if (k == HostStream) host_send_done(pkt);
      if (k == ReturnLink) host_receive_done(pkt);
    end
  endfunction

  function automatic void monitor_links();
    if (trace_links) begin
      for (int k = 0; k < NumStreams; k++) begin
        if (k == HostStream ? link_raw[0].valid : link_out[k].valid) begin
          $display("[%0d] stream %0d %s%s %08h", cycle, k,
                   (k == HostStream ? link_raw[0].sop : link_out[k].sop) ? "S" : "-",
                   (k == HostStream ? link_raw[0].eop : link_out[k].eop) ? "E" : "-",
                   k == HostStream ? link_raw[0].data : link_out[k].data);
        end
      end
    end
    for (int k = 0; k < NumLinks; k++) monitor_stream(k, link_out[k]);
    monitor_stream(HostStream, link_raw[0]);
    if (measure_on) measure_cycles++;
  endfunction

  // ===========================================================================
  // Host report outputs
  // ===========================================================================

  function automatic void watch_host_reports();
    logic     [RingW-1:0] word;
    pkt_hdr_t             hit_header;
    if (host_regs_undeliverable_p) undeliverable_pulses++;
    for (int d = 0; d < NumDomains; d++) begin
      if (host_regs_power_fail_p[d]) power_fail_pulses[d]++;
      if (host_regs_link_error_p[d]) begin
        link_error_pulses[d]++;
        read_open[d] = 0;
        need_sync[d] = 1;
        for (int s = 0; s < 16; s++) send_count[d][s] = 0;
        sync_open[d] = 0;
        note($sformatf("link error pulse dst %0d", d));
      end
      if (host_sched_status_valid[d]) begin
        status_reports[d]++;
        note($sformatf("status report %0d word %08h", d, RingW'(host_sched_status[d])));
        if (status_expect[d].size() == 0) begin
          fail($sformatf("status report for domain %0d with no good STATUS received", d));
        end else begin
          word = status_expect[d].pop_front();
          if (RingW'(host_sched_status[d]) !== word) begin
            fail($sformatf(
                 "status report for domain %0d is %08h, STATUS carried %08h",
                 d,
                 host_sched_status[d],
                 word
                 ));
          end
        end
      end
      if (dom_pwr_on[d] && !dom_pwr_on_q[d]) begin
        need_sync[d] = 1;
        sync_open[d] = 0;
      end
      if (!dom_pwr_on[d]) begin
        sync_open[d] = 0;
        read_open[d] = 0;
        for (int s = 0; s < 16; s++) send_count[d][s] = 0;
      end
    end
    if (host_regs_inject_done_p) begin
      inject_done_pulses++;
      if (!inject_armed) fail("inject_done_p while injection was not armed");
      inject_armed <= 1'b0;
    end else if (arm_request) begin
      inject_armed <= 1'b1;
      arm_request = 0;
    end
    for (int k = 0; k < NumLinks; k++) begin
      if (fault_hit_p[k]) begin
        fault_hits_total++;
        hit_header = pkt_hdr_t'(link_raw[k].data);
        fault_hits_op[hit_header.op]++;
        if (fault_left[k] > 0) begin
          fault_left[k]--;
          if (fault_left[k] == 0) fault_cfg[k] <= FaultOff;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Reset entry
  // ===========================================================================

  function automatic void enter_reset();
    in_reset = 1;
    reset_count++;
    rst_hold_n <= 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_cur[c] >= 0 && (chan_beat[c] > 0 || !directed_in_reset)) begin
        reqs[chan_cur[c]].abandoned = 1;
        chan_cur[c] = -1;
      end
      for (int i = 0; i < chan_out[c].size(); i++) reqs[chan_out[c][i]].abandoned = 1;
      chan_out[c].delete();
    end
    for (int d = 0; d < NumDomains; d++) begin
      need_sync[d] = 1;
      sync_open[d] = 0;
      read_open[d] = 0;
      for (int s = 0; s < 16; s++) send_count[d][s] = 0;
      wr_count[d] = 0;
      rd_wait[d]  = 0;
      status_expect[d].delete();
      write_open[d].delete();
    end
    for (int k = 0; k < NumStreams; k++) mon_in_pkt[k] = 0;
    for (int d = 0; d < NumDomains; d++) offer_q[d] = 0;
    if (inject_armed) inject_armed <= 1'b0;
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  always @(posedge clk) begin
    bit running;
    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    running = rst_n;
    if (!rst_n) begin
      if (!in_reset) enter_reset();
      if (host_chan_req_ready !== '0) fail("host ready during reset");
      if (host_chan_cpl_valid !== '0) fail("completion during reset");
      if (release_req && rst_async_n) begin
        rst_hold_n <= 1'b1;
        release_req = 0;
        in_reset = 0;
        running = 1;
      end
    end else begin
      monitor_links();
      check_idle_offer();
      accept_beats();
      check_completions();
      watch_endpoints();
      watch_host_reports();
      check_deadlines();
      check_idle();
      check_status_due();
      watch_queue();
    end
    drive_channels(running);
    dom_pwr_on_q <= dom_pwr_on;
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic wait_cycles(int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_idle();
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_cur[c] >= 0 || chan_out[c].size() > 0 || chan_directed[c].size() > 0) return 0;
      if (chan_quota[c] > 0 && (c < NumDomains ? !dst_pause[c] : (c == ExtChannel && ext_enable)))
        return 0;
    end
    return 1;
  endfunction

  task automatic drain();
    /*verilator no_inline_task*/
    int t;
    t = 0;
    while (!all_idle() && t < DrainLimit) begin
      @(posedge clk);
      t++;
    end
    if (!all_idle()) fail($sformatf("traffic did not drain within %0d cycles", DrainLimit));
    wait_cycles(400);
  endtask

  function automatic bit presenting_to(int d);
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_cur[c] >= 0 && reqs[chan_cur[c]].dst == d) return 1;
    end
    return 0;
  endfunction

  function automatic int outstanding_to(int d);
    int n;
    n = 0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int i = 0; i < chan_out[c].size(); i++) if (reqs[chan_out[c][i]].dst == d) n++;
    end
    return n;
  endfunction

  // Stop new requests to d and wait until none is being presented
  task automatic pause_dst(int d, bit wait_outstanding);
    /*verilator no_inline_task*/
    int t;
    dst_pause[d] = 1;
    t = 0;
    while ((presenting_to(
        d
    ) || (wait_outstanding && outstanding_to(
        d
    ) > 0)) && t < DrainLimit) begin
      @(posedge clk);
      t++;
    end
    if (t >= DrainLimit) fail($sformatf("traffic to dst %0d did not stop", d));
  endtask

  task automatic reset_pulse(int length);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_async_n = 1'b0;
    wait_cycles(length);
    @(negedge clk);
    rst_async_n = 1'b1;
    release_req = 1;
    while (!rst_n) @(posedge clk);
  endtask

  task automatic power_down(int d);
    /*verilator no_inline_task*/
    @(posedge clk);
    dom_pwr_on[d] <= 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int i = 0; i < chan_out[c].size(); i++) begin
        if (reqs[chan_out[c][i]].dst == d) begin
          reqs[chan_out[c][i]].may_fail = 1;
          reqs[chan_out[c][i]].fail_deadline = cycle + longint'(PowerFailBound);
          power_outstanding++;
        end
      end
    end
    note($sformatf("power down %0d", d));
  endtask

  task automatic power_up(int d);
    /*verilator no_inline_task*/
    @(posedge clk);
    dom_pwr_on[d] <= 1'b1;
    note($sformatf("power up %0d", d));
  endtask

  function automatic void set_all_quota(int n);
    for (int c = 0; c < NumChannels; c++) chan_quota[c] = n;
  endfunction

  function automatic void fault_all(fault_cfg_t cfg);
    for (int k = 0; k < NumLinks; k++) begin
      fault_cfg[k] <= cfg;
      fault_left[k] = 0;
    end
  endfunction

  task automatic fault_once(int k, fault_cfg_t cfg);
    /*verilator no_inline_task*/
    fault_count(k, cfg, 1);
  endtask

  task automatic fault_count(int k, fault_cfg_t cfg, int count);
    /*verilator no_inline_task*/
    int t;
    fault_left[k] = count;
    fault_cfg[k] <= cfg;
    t = 0;
    while (fault_left[k] > 0 && t < DrainLimit) begin
      @(posedge clk);
      t++;
    end
    if (fault_left[k] > 0) fail($sformatf("injector on link %0d found no matching packet", k));
  endtask

  function automatic fault_cfg_t make_fault(int rate, logic [15:0] op_mask, logic [15:0] node_mask,
                                            logic [1:0] place);
    fault_cfg_t cfg;
    cfg = FaultOff;
    cfg.enable = rate > 0;
    cfg.always_hit = rate >= 65536;
    cfg.rate = (rate >= 65536) ? 16'hFFFF : 16'(rate);
    cfg.op_mask = op_mask;
    cfg.node_mask = node_mask;
    cfg.place = place;
    return cfg;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Random traffic on every channel, bit flips on every link
  task automatic test_random();
    /*verilator no_inline_task*/
    int rate;
    int place;
    int nreq;
    rate  = 0;
    place = 0;
    nreq  = 250;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("place=%d", place));
    void'($value$plusargs("nreq=%d", nreq));
    if (rate > 0)
      starve_bound = longint'(WindowDepth) * (longint'(host_cfg.attempt_limit) + 1) *
        (longint'(host_cfg.response_timeout) + 200) + 4000;
    $display("random: %0d requests a channel, %0d flips per 65536 packets a link, place %0d", nreq,
             rate, place);
    fault_all(make_fault(rate, OpMaskAll, 16'hFFFF, 2'(place)));
    set_all_quota(nreq);
    drain();
    fault_all(FaultOff);
    if (rate > 0 && fault_hits_total == 0) fail("no fault was injected");
  endtask

  // DR-2: corrupted RDATA and STATUS during read traffic
  task automatic test_dr2();
    /*verilator no_inline_task*/
    int nreq;
    nreq = 200;
    void'($value$plusargs("nreq=%d", nreq));
    wr_pct = 30;
    wlen_max = 4;
    addr_span = 16;
    starve_bound = 20000;
    fault_cfg[ReturnLink] <= make_fault(12000, 16'h0500, 16'hFFFF, PlaceAny);
    fault_cfg[2] <= make_fault(8000, 16'h0500, 16'h0003, PlaceAny);
    set_all_quota(nreq);
    drain();
    fault_all(FaultOff);
    $display("dr2: %0d RDATA and %0d STATUS corrupted", fault_hits_op[OP_RDATA],
             fault_hits_op[OP_STATUS]);
    if (fault_hits_op[OP_RDATA] < 10 || fault_hits_op[OP_STATUS] < 10) begin
      fail("too few RDATA or STATUS packets were corrupted for the test to count");
    end
  endtask

  // Persistent corruption to one destination until the attempt limit fails it
  task automatic test_attempt_limit();
    /*verilator no_inline_task*/
    int d;
    int pulses;
    d = 2;
    void'($value$plusargs("dst=%d", d));
    host_cfg.attempt_limit <= 4'd3;
    host_cfg.response_timeout <= 16'd300;
    starve_bound = longint'(WindowDepth) * 4 * 500 + 4000;
    set_all_quota(100000);
    wait_cycles(1500);

    pause_dst(d, 1);
    fault_cfg[0] <= make_fault(65536, OpMaskRequests, 16'(1 << d), PlaceAny);
    dst_must_fail[d] = 1;
    dst_pause[d] = 0;
    wait_cycles(6000);

    pause_dst(d, 1);
    fault_cfg[0] <= FaultOff;
    dst_must_fail[d] = 0;
    pulses = link_error_pulses[d];
    if (pulses == 0) fail($sformatf("no link error reported for dst %0d", d));
    if (link_error_cpls == 0) fail("no request completed with link_error");
    dst_pause[d] = 0;
    wait_cycles(4000);
    set_all_quota(0);
    drain();
    for (int o = 0; o < NumDomains; o++) begin
      if (o != d && link_error_pulses[o] != 0) fail($sformatf("link error on healthy dst %0d", o));
    end
    $display("attempt_limit: %0d link_error completions, %0d link error pulses on dst %0d",
             link_error_cpls, link_error_pulses[d], d);
  endtask

  // Link error taken while a SYNC is outstanding, then a clean link at once
  task automatic test_sync_fail();
    /*verilator no_inline_task*/
    int d;
    int t;
    d = 1;
    void'($value$plusargs("dst=%d", d));
    host_cfg.attempt_limit <= 4'd2;
    host_cfg.response_timeout <= 16'd300;
    starve_bound = longint'(WindowDepth) * 3 * 500 + 4000;
    set_all_quota(100000);
    wait_cycles(1000);

    pause_dst(d, 1);
    fault_cfg[0] <= make_fault(65536, OpMaskRequests, 16'(1 << d), PlaceAny);
    dst_must_fail[d] = 1;
    dst_pause[d] = 0;
    t = 0;
    while (link_error_pulses[d] < 2 && t < DrainLimit) begin
      @(posedge clk);
      t++;
    end
    if (link_error_pulses[d] < 2) fail($sformatf("dst %0d: fewer than two link errors", d));
    fault_cfg[0] <= FaultOff;
    dst_must_fail[d] = 0;
    dst_may_fail[d]  = 1;
    wait_cycles(50);
    dst_may_fail[d] = 0;
    wait_cycles(4000);
    set_all_quota(0);
    drain();
    $display("sync_fail: %0d link error pulses on dst %0d, %0d SYNC sent", link_error_pulses[d], d,
             sync_sent);
  endtask

  // Model case M-1: READ then WRITE of the same words, the RDATA lost once
  task automatic test_m1();
    /*verilator no_inline_task*/
    status_period = 0;
    for (int d = 0; d < NumDomains; d++) begin
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= make_fault(65536, 16'(1 << OP_RDATA), 16'(1 << d), PlaceAny);
      push_directed(d, OP_READ, d, 2, 4);
      push_directed(d, OP_WRITE, d, 2, 4);
      wait_quiet();
    end
  endtask

  // Model case M-2: two READs back to back, the first RDATA lost once
  task automatic test_m2();
    /*verilator no_inline_task*/
    status_period = 0;
    for (int d = 0; d < NumDomains; d++) begin
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= make_fault(65536, 16'(1 << OP_RDATA), 16'(1 << d), PlaceAny);
      push_directed(d, OP_READ, d, 3, 8);
      push_directed(d, OP_READ, d, 1, 9);
      wait_quiet();
    end
  endtask

  // Model case M-3: four WRITEs each corrupted twice while RDATA of the other domains
  // loads the return link
  task automatic test_m3();
    /*verilator no_inline_task*/
    wr_pct = 0;
    rlen_min = MaxReadLen;
    gap_pct = 0;
    ext_enable = 0;
    for (int d = 0; d < NumDomains; d++) begin
      for (int c = 0; c < NumDomains; c++) chan_quota[c] = (c == d) ? 0 : 60;
      wait_cycles(100);
      fault_left[d] = 2 * WindowDepth;
      fault_cfg[d] <= make_fault(65536, 16'(1 << OP_WRITE), 16'(1 << d), PlaceAny);
      for (int i = 0; i < WindowDepth; i++) push_directed(d, OP_WRITE, d, 2, 16 + 2 * i);
      set_all_quota(0);
      wait_quiet();
    end
  endtask

  // Model case M-4: every response from one endpoint lost for a while
  task automatic test_m4();
    /*verilator no_inline_task*/
    int d;
    int pulses;
    d = 1;
    void'($value$plusargs("dst=%d", d));
    host_cfg.attempt_limit <= 4'd2;
    host_cfg.response_timeout <= 16'd300;
    starve_bound = longint'(WindowDepth) * 3 * 500 + 4000;
    set_all_quota(100000);
    wait_cycles(1000);

    pause_dst(d, 1);
    fault_cfg[ReturnLink] <= make_fault(65536, OpMaskResponses, 16'(1 << d), PlaceAny);
    dst_must_error[d] = 1;
    dst_pause[d] = 0;
    wait_cycles(5000);

    pause_dst(d, 1);
    fault_cfg[ReturnLink] <= FaultOff;
    dst_must_error[d] = 0;
    pulses = link_error_pulses[d];
    dst_pause[d] = 0;
    wait_cycles(3000);
    set_all_quota(0);
    drain();
    if (pulses == 0) fail($sformatf("no link error on dst %0d while its responses were lost", d));
    if (link_error_pulses[d] != pulses) fail($sformatf("link error on dst %0d after recovery", d));
    $display("m4: %0d link_error completions, %0d link error pulses", link_error_cpls, pulses);
  endtask

  // Model case P-1: attempt limit 1 and an injected CRC error on a WRITE to domain 2
  task automatic test_p1();
    /*verilator no_inline_task*/
    int d;
    int t;
    d = 2;
    host_cfg.attempt_limit <= 4'd1;
    set_all_quota(100000);
    wait_cycles(800);
    for (int round = 0; round < 3; round++) begin
      dst_may_fail[d] = 1;
      for (int c = 0; c < NumChannels; c++) begin
        for (int i = 0; i < chan_out[c].size(); i++) begin
          if (reqs[chan_out[c][i]].dst == d) reqs[chan_out[c][i]].may_fail = 1;
        end
      end
      host_cfg.inject_op  <= OP_WRITE;
      host_cfg.inject_dst <= NodeW'(d);
      @(posedge clk);
      arm_request = 1;
      t = 0;
      while (inject_done_pulses == 0 && t < InjectBound) begin
        @(posedge clk);
        t++;
      end
      inject_done_pulses = 0;
      t = 0;
      while (link_error_pulses[d] <= round && t < InjectBound) begin
        @(posedge clk);
        t++;
      end
      if (link_error_pulses[d] <= round)
        fail($sformatf("round %0d: no link error on dst %0d", round, d));
      if (inject_bad_id < 0 || !reqs[inject_bad_id].done || !reqs[inject_bad_id].link_error) begin
        wait_cycles(20);
        if (inject_bad_id < 0 || !reqs[inject_bad_id].link_error) begin
          fail($sformatf("round %0d: injected WRITE id %0d did not fail", round, inject_bad_id));
        end
      end
      wait_cycles(40);
      dst_may_fail[d] = 0;
      wait_cycles(1500);
    end
    set_all_quota(0);
    drain();
  endtask

  // Directed cases of the replay rules, one destination at a time
  task automatic wait_quiet();
    /*verilator no_inline_task*/
    drain();
    for (int k = 0; k < NumLinks; k++) begin
      if (fault_left[k] > 0)
        fail($sformatf("case left %0d faults unused on link %0d", fault_left[k], k));
      fault_cfg[k] <= FaultOff;
      fault_left[k] = 0;
    end
    @(posedge clk);
  endtask

  task automatic test_model_cases();
    /*verilator no_inline_task*/
    fault_cfg_t cfg;
    int         e;
    status_period = 0;
    for (int d = 0; d < NumDomains; d++) begin

      // READ then WRITE of the same words, the RDATA lost once
      cfg = make_fault(65536, 16'(1 << OP_RDATA), 16'(1 << d), PlaceAny);
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= cfg;
      push_directed(d, OP_READ, d, 4, 8);
      push_directed(d, OP_WRITE, d, 4, 8);
      push_directed(d, OP_READ, d, 4, 8);
      wait_quiet();

      // Same with the STATUS of the WRITE lost once and a READ behind it
      cfg = make_fault(65536, 16'(1 << OP_STATUS), 16'(1 << d), PlaceAny);
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= cfg;
      push_directed(d, OP_WRITE, d, 2, 12);
      push_directed(d, OP_READ, d, 2, 12);
      push_directed(d, OP_WRITE, d, 2, 12);
      wait_quiet();

      // A refused WRITE followed by a corrupted one under passing traffic, so the NACK can
      // overtake the STATUS that carries the refusal code
      wr_pct   = 100;
      wlen_min = MaxPayload;
      gap_pct  = 0;
      for (int c = 0; c < NumDomains; c++) chan_quota[c] = (c == d) ? 0 : 40;
      ext_enable = 0;
      wait_cycles(100);
      for (int i = 0; i < 3; i++) begin
        cfg = make_fault(65536, 16'(1 << OP_WRITE), 16'(1 << d), PlaceAny);
        cfg.len_match = 5'd2;
        fault_left[d] = 1;
        fault_cfg[d] <= cfg;
        push_directed(d, OP_WRITE, d, 1, int'(RefusedBase) + 8);
        push_directed(d, OP_WRITE, d, 2, 24);
        wait_cycles(300);
      end
      set_all_quota(0);
      wait_quiet();
      wr_pct = 60;
      wlen_min = 1;
      gap_pct = 20;
      ext_enable = 1;

      // More bad packets at one endpoint than its transmit queue holds. The link into node d
      // corrupts its own requests, and the link into node e turns requests to e into requests
      // to d with a bad CRC, which only works for an upstream e.
      cfg = make_fault(65536, OpMaskRequests, 16'(1 << d), PlaceAny);
      fault_left[d] = 4;
      fault_cfg[d] <= cfg;
      e = (d == 2) ? 0 : d ^ 1;
      if (e < d) begin
        cfg = make_fault(65536, 16'(1 << OP_WRITE), 16'(1 << e), PlaceHeader);
        cfg.fixed_bit = 1;
        cfg.bit_index = (d ^ e) == 1 ? 5'd28 : 5'd29;
        fault_left[e] = 4;
        fault_cfg[e] <= cfg;
      end
      for (int i = 0; i < 4; i++) begin
        push_directed(d, OP_WRITE, d, 3, 32 + 4 * i);
        if (e < d) push_directed(e, OP_WRITE, e, 3, 32 + 4 * i);
      end
      wait_quiet();

      // SYNC lost, then its STATUS lost
      pause_dst(d, 1);
      power_down(d);
      wait_cycles(50);
      power_up(d);
      wait_cycles(20);
      dst_pause[d] = 0;
      cfg = make_fault(65536, 16'(1 << OP_SYNC), 16'(1 << d), PlaceAny);
      fault_left[0] = 1;
      fault_cfg[0] <= cfg;
      cfg = make_fault(65536, 16'(1 << OP_STATUS), 16'(1 << d), PlaceAny);
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= cfg;
      push_directed(d, OP_WRITE, d, 2, 40);
      push_directed(d, OP_READ, d, 2, 40);
      wait_quiet();
    end
  endtask

  // Power-down and power-up of each domain in mid-traffic
  task automatic test_power();
    /*verilator no_inline_task*/
    int order[$];
    int down;
    int up_wait;
    down = 1500;
    up_wait = 20;
    void'($value$plusargs("down=%d", down));
    void'($value$plusargs("up_wait=%d", up_wait));
    for (int d = 0; d < NumDomains; d++) order.push_back(d);
    order.shuffle();
    wr_pct = 80;
    set_all_quota(100000);
    wait_cycles(1000);
    foreach (order[i]) begin
      pause_dst(order[i], 0);
      power_down(order[i]);
      if (down > 200) begin
        wait_cycles(100);
        push_directed(order[i], OP_WRITE, order[i], 2, 48);
        push_directed(NumDomains, OP_READ, order[i], 1, 48);
        wait_cycles(down - 100);
      end else begin
        wait_cycles(down);
      end
      power_up(order[i]);
      wait_cycles(up_wait);
      dst_pause[order[i]] = 0;
      wait_cycles(1500);
    end
    set_all_quota(0);
    drain();
    $display("power: %0d requests outstanding at power-down, %0d link_error completions",
             power_outstanding, link_error_cpls);
    if (power_outstanding == 0) fail("no request was outstanding at any power-down");
    for (int d = 0; d < NumDomains; d++) begin
      if (link_error_pulses[d] != 0)
        fail($sformatf("link error pulse on dst %0d for a power loss", d));
    end
  endtask

  // Every request failed by a power loss is counted by its own pulse, and no
  // other failure is
  task automatic test_power_report();
    /*verilator no_inline_task*/
    int total;
    test_power();
    total = 0;
    for (int d = 0; d < NumDomains; d++) begin
      total += power_fail_pulses[d];
      if (power_fail_pulses[d] != link_error_dst[d])
        fail($sformatf(
             "dst %0d: %0d power failure pulses, %0d link_error completions",
             d,
             power_fail_pulses[d],
             link_error_dst[d]
             ));
    end
    if (total == 0) fail("no request failed by a power loss");
    $display("power_report: %0d power failure pulses", total);
  endtask

  // Idle flags with requests waiting at the channels behind long writes
  task automatic test_idle_offer();
    /*verilator no_inline_task*/
    wr_pct = 90;
    beat_gap_pct = 30;
    set_all_quota(400);
    drain();
    $display("idle_offer: %0d cycles checked with a request offered", offer_checks);
    if (offer_checks == 0) fail("no request was offered");
  endtask

  // Headers corrupted into an unused dst come back to the host
  task automatic test_undeliverable();
    /*verilator no_inline_task*/
    fault_cfg_t cfg;
    int expected;
    gap_pct = 60;
    set_all_quota(100000);
    wait_cycles(500);
    for (int d = 0; d < NumDomains; d++) begin
      cfg = make_fault(65536, 16'h0006, 16'(1 << d), PlaceHeader);
      cfg.fixed_bit = 1;
      cfg.bit_index = 5'd30;
      fault_once(0, cfg);
      wait_cycles(1500);
    end
    for (int d = 0; d < NumDomains; d++) begin
      cfg = make_fault(65536, OpMaskResponses, 16'(1 << d), PlaceHeader);
      cfg.fixed_bit = 1;
      cfg.bit_index = 5'd30;
      fault_once(ReturnLink, cfg);
      wait_cycles(1500);
    end
    set_all_quota(0);
    drain();
    expected = 2 * NumDomains;
    if (undeliverable_seen != expected) begin
      fail($sformatf(
           "%0d undeliverable packets reached the host, %0d injected", undeliverable_seen, expected
           ));
    end
    $display("undeliverable: %0d injected, %0d pulses", expected, undeliverable_pulses);
  endtask

  // External requests to a node above the domains, under traffic. Each is taken
  // with all its beats, never sent, and completes with link_error.
  task automatic test_bad_dst();
    /*verilator no_inline_task*/
    int first;
    gap_pct = 30;
    set_all_quota(100000);
    wait_cycles(500);
    first = reqs.size();
    for (int i = 0; i < 24; i++) begin
      if (i % 2 == 0) begin
        push_directed(NumDomains, OP_WRITE, $urandom_range(15, NumDomains),
                      $urandom_range(MaxPayload, 1), 16);
      end else begin
        push_directed(NumDomains, OP_READ, $urandom_range(15, NumDomains), $urandom_range(4, 1),
                      16);
      end
      push_directed(NumDomains, OP_READ, i % NumDomains, 1, 16);
      wait_cycles($urandom_range(200, 20));
    end
    set_all_quota(0);
    drain();
    for (int id = first; id < reqs.size(); id++) begin
      if (reqs[id].chan == NumDomains && reqs[id].dst >= NumDomains &&
          !(reqs[id].done && reqs[id].link_error)) begin
        fail($sformatf("id %0d to node %0d did not complete with link_error", id, reqs[id].dst));
      end
    end
  endtask

  // Safety-test CRC injection of one request of a chosen op and dst
  task automatic arm_and_wait(pkt_op_e op, int d);
    /*verilator no_inline_task*/
    int sent_before;
    int t;
    sent_before = inject_bad_sends;
    host_cfg.inject_op  <= op;
    host_cfg.inject_dst <= NodeW'(d);
    @(posedge clk);
    arm_request = 1;
    t = 0;
    while (inject_done_pulses == 0 && t < InjectBound) begin
      @(posedge clk);
      t++;
    end
    if (t >= InjectBound) fail($sformatf("inject_done_p missing for %s to %0d", op_name(op), d));
    wait_cycles(400);
    if (inject_bad_sends != sent_before + 1) begin
      fail($sformatf(
           "inject %s to %0d: %0d requests sent with a bad CRC, expected 1",
           op_name(
               op
           ),
           d,
           inject_bad_sends - sent_before
           ));
    end else if (inject_bad_op != op || int'(inject_bad_dst) != d) begin
      fail($sformatf(
           "inject %s to %0d corrupted %s to %0d",
           op_name(
               op
           ),
           d,
           op_name(
               inject_bad_op
           ),
           inject_bad_dst
           ));
    end
    if (inject_done_pulses != 1) begin
      fail($sformatf("inject %s to %0d: %0d done pulses", op_name(op), d, inject_done_pulses));
    end
    inject_done_pulses = 0;
  endtask

  task automatic test_inject();
    /*verilator no_inline_task*/
    int d;
    set_all_quota(100000);
    wait_cycles(500);
    for (int i = 0; i < NumDomains; i++) begin
      arm_and_wait(OP_WRITE, i);
      arm_and_wait(OP_READ, i);
    end

    d = 2;
    pause_dst(d, 1);
    power_down(d);
    wait_cycles(100);
    host_cfg.inject_op  <= OP_SYNC;
    host_cfg.inject_dst <= NodeW'(d);
    @(posedge clk);
    arm_request = 1;
    power_up(d);
    wait_cycles(20);
    dst_pause[d] = 0;
    wait_cycles(InjectBound);
    if (inject_done_pulses != 1 || inject_bad_op != OP_SYNC) begin
      fail($sformatf(
           "inject SYNC to %0d: %0d done pulses, last corrupted op %s",
           d,
           inject_done_pulses,
           op_name(
               inject_bad_op
           )
           ));
    end
    set_all_quota(0);
    drain();
    $display("inject: %0d requests corrupted by the host", inject_bad_sends);
  endtask

  // Controller reset in mid-traffic and requests in the first cycle after it
  task automatic test_reset();
    /*verilator no_inline_task*/
    set_all_quota(100000);
    wait_cycles(2000);
    reset_pulse(8);
    wait_cycles(2000);
    reset_pulse(3);
    wait_cycles(1500);

    // Requests held through reset and taken in the first cycle after it
    set_all_quota(0);
    @(negedge clk);
    rst_async_n = 1'b0;
    wait_cycles(2);
    directed_in_reset = 1;
    for (int c = 0; c < NumChannels; c++) begin
      if (c < NumDomains) push_directed(c, OP_WRITE, c, 2, 16 * c);
      else if (c == ExtChannel) push_directed(c, OP_READ, 3, 2, 16 * 3);
    end
    wait_cycles(4);
    @(negedge clk);
    rst_async_n = 1'b1;
    release_req = 1;
    while (!rst_n) @(posedge clk);
    directed_in_reset = 0;
    drain();
    set_all_quota(300);
    drain();
    if (reset_count < 4) fail("fewer resets than planned");
  endtask

  // Words per cycle on every link with four destinations loaded
  task automatic measure(string name, pkt_op_e op, int len, int warm, int span,
                         output real host_rate);
    /*verilator no_inline_task*/
    gap_pct = 0;
    beat_gap_pct = 0;
    wr_pct = (op == OP_WRITE) ? 100 : 0;
    wlen_min = len;
    wlen_max = len;
    rlen_min = len;
    rlen_max = len;
    ext_enable = 0;
    for (int c = 0; c < NumDomains; c++) chan_quota[c] = 1000000;
    wait_cycles(warm);
    for (int k = 0; k < NumStreams; k++) begin
      busy_cycles[k] = 0;
      min_gap[k] = 1000000;
      last_eop_cycle[k] = 0;
    end
    measure_cycles = 0;
    measure_on = 1;
    wait_cycles(span);
    measure_on = 0;
    set_all_quota(0);
    $display(
        "THROUGHPUT %s host->node0 %.3f  node0->node1 %.3f  node1->node2 %.3f  node2->node3 %.3f  node3->host %.3f words/cycle  (min gap on host link %0d)",
        name, real'(busy_cycles[0]) / measure_cycles, real'(busy_cycles[1]) / measure_cycles,
        real'(busy_cycles[2]) / measure_cycles, real'(busy_cycles[3]) / measure_cycles,
        real'(busy_cycles[4]) / measure_cycles, min_gap[0]);
    host_rate = real'(busy_cycles[0]) / measure_cycles;
    drain();
  endtask

  task automatic test_throughput();
    /*verilator no_inline_task*/
    real rate;
    real target;
    target = 20.0 / 38.0;
    measure("WRITE3", OP_WRITE, 3, 500, 4000, rate);
    if (rate < target) begin
      fail($sformatf("host link carries %.3f words/cycle of 3-word WRITEs, below %.3f", rate, target
           ));
    end
    measure("WRITE16", OP_WRITE, 16, 500, 4000, rate);
    measure("WRITE1", OP_WRITE, 1, 500, 4000, rate);
    measure("READ4", OP_READ, 4, 500, 4000, rate);
  endtask

  // A refused WRITE whose STATUS is lost once
  task automatic test_code_lost();
    /*verilator no_inline_task*/
    fault_cfg_t cfg;
    status_period = 0;
    for (int d = 0; d < NumDomains; d++) begin
      push_directed(d, OP_WRITE, d, 2, 16 * d);
      wait_quiet();
      cfg = make_fault(65536, 16'(1 << OP_STATUS), 16'(1 << d), PlaceAny);
      fault_left[ReturnLink] = 1;
      fault_cfg[ReturnLink] <= cfg;
      push_directed(d, OP_WRITE, d, 1, int'(RefusedBase) + d);
      wait_quiet();
    end
  endtask

  // READs to one endpoint resent on a short timeout while the bench keeps the
  // endpoint's packets off the ring, so its transmit queue fills whatever the
  // node's insertion timing. The load is the RDATA of the other domains, or
  // with +write_load their WRITEs, which pass node 0 on the host link. Every
  // READ has its own address so that reads can be matched to copies and
  // counted per READ.
  task automatic test_queue_full();
    /*verilator no_inline_task*/
    int d;
    int nread;
    int timeout;
    int full_copies;
    int room_copies;
    int guard;
    int in_seq_before;
    int in_seq_held;
    read_count_t count;
    d = 3;
    nread = 40;
    timeout = 24;
    void'($value$plusargs("dst=%d", d));
    void'($value$plusargs("nread=%d", nread));
    void'($value$plusargs("read_timeout=%d", timeout));
    status_period = 0;
    host_cfg.attempt_limit <= 4'd15;
    push_directed(d, OP_WRITE, d, 1, 4);
    wait_quiet();

    // Link into the node loaded by the other domains
    wr_pct = $test$plusargs("write_load") ? 100 : 0;
    rlen_min = MaxReadLen;
    gap_pct = 0;
    ext_enable = 0;
    starve_bound = 40000;
    for (int c = 0; c < NumDomains; c++) chan_quota[c] = (c == d) ? 0 : 100000;
    wait_cycles(300);

    host_cfg.response_timeout <= 16'(timeout);
    queue_dst = d;
    queue_used = 0;
    queue_expected = send_top[d] + 1'b1;
    queue_watch = 1;
    @(negedge clk);
    tx_hold[d] = 1'b1;
    for (int i = 0; i < nread; i++) push_directed(d, OP_READ, d, MaxReadLen, 8 + 4 * i);

    // Queue full behind the hold, resent copies meet it
    guard = 0;
    while (queue_used < QueueSlots && guard < FillLimit) begin
      @(posedge clk);
      guard++;
    end
    if (queue_used < QueueSlots) fail($sformatf("queue of endpoint %0d not full behind the hold", d));
    wait_cycles(HoldTimeouts * timeout);

    // One RDATA let out and kept on the return link until a resent copy of
    // its READ has taken the freed slot. The host then sends the next READ,
    // which meets the full queue, and resends it while the hold lasts.
    g_link[ReturnLink].u_fault.hold_src = NodeW'(d);
    g_link[ReturnLink].u_fault.hold_op  = OP_RDATA;
    g_link[ReturnLink].u_fault.hold_arm = 1'b1;
    @(negedge clk);
    tx_hold[d] = 1'b0;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(node_ep_tx_ready[d] && ep_node_tx_flit[d].valid && ep_node_tx_flit[d].sop) &&
               guard < FillLimit);
    if (guard >= FillLimit) fail($sformatf("endpoint %0d sent no RDATA when the hold opened", d));
    @(negedge clk);
    tx_hold[d] = 1'b1;
    guard = 0;
    while (!(g_link[ReturnLink].u_fault.held && queue_used == QueueSlots) && guard < FillLimit) begin
      @(posedge clk);
      guard++;
    end
    if (!g_link[ReturnLink].u_fault.held) fail("RDATA not kept on the return link");
    if (queue_used < QueueSlots) fail("freed slot not taken again by a resent READ");
    in_seq_before = queue_drops_in_seq;
    g_link[ReturnLink].u_fault.hold_release = 1'b1;
    wait_cycles(HoldTimeouts * timeout + ClaimLimit);
    in_seq_held = queue_drops_in_seq - in_seq_before;
    g_link[ReturnLink].u_fault.hold_arm = 1'b0;
    if (g_link[ReturnLink].u_fault.held) fail("kept RDATA never released");
    if (g_link[ReturnLink].u_fault.hold_captures != 1)
      fail($sformatf("%0d RDATA kept on the return link, expected 1",
                     g_link[ReturnLink].u_fault.hold_captures));
    @(negedge clk);
    tx_hold[d] = 1'b0;
    while (chan_directed[d].size() > 0 || chan_cur[d] >= 0 || chan_out[d].size() > 0) @(posedge clk);

    // Load off, normal timeout, queue emptied
    host_cfg.response_timeout <= 16'd400;
    set_all_quota(0);
    drain();
    queue_watch = 0;

    $display(
        "queue_full: endpoint %0d, %0d copies, %0d reads, %0d dropped on a full queue (%0d in sequence), %0d cycles full, peak %0d, %0d in sequence under the hold",
        d, queue_copies, queue_execs, queue_drops, queue_drops_in_seq, queue_runs, queue_peak,
        in_seq_held);
    if (queue_copies_open.size() != 0) fail("READ copies left unclaimed");
    if (queue_runs == 0) fail($sformatf("transmit queue of endpoint %0d never counted full", d));
    if (in_seq_held == 0) fail("no in-sequence READ arrived while the held queue was full");
    if (queue_used != 0) fail($sformatf("%0d RDATA never sent", queue_used));

    // Runs of each READ at the register port
    full_copies = 0;
    room_copies = 0;
    if (queue_reads.size() != nread) begin
      fail($sformatf("copies of %0d READs reached endpoint %0d, %0d sent", queue_reads.size(), d,
                     nread));
    end
    foreach (queue_reads[addr]) begin
      count = queue_reads[addr];
      full_copies += count.full;
      room_copies += count.room;
      if (count.runs == 0 || count.runs > count.copies - count.full ||
          count.runs < count.room) begin
        fail($sformatf("READ seq %0d at %0h ran %0d times from %0d copies, %0d with room, %0d full",
                       count.seq, addr, count.runs, count.copies, count.room, count.full));
      end
    end
    $display("queue_full: %0d READs, %0d copies with room and %0d on a full queue",
             queue_reads.size(), room_copies, full_copies);

    // Link still in sequence
    push_directed(d, OP_WRITE, d, 1, 5);
    wait_quiet();
  endtask

  // Response codes of refused accesses, one request at a time
  task automatic test_codes();
    /*verilator no_inline_task*/
    status_period = 0;
    push_directed(NumDomains, OP_WRITE, 7, 2, 0);
    drain();
    push_directed(NumDomains, OP_READ, 15, 1, 0);
    drain();
    for (int d = 0; d < NumDomains; d++) begin
      push_directed(d, OP_WRITE, d, 2, 16 * d);
      drain();
      push_directed(d, OP_WRITE, d, 3, int'(RefusedBase) + 4);
      drain();
      push_directed(d, OP_WRITE, d, 4, 32 + d);
      drain();
      push_directed(NumDomains, OP_READ, d, 2, int'(RefusedBase));
      drain();
      push_directed(NumDomains, OP_READ, d, 4, 16 * d);
      drain();
      push_directed(d, OP_WRITE, d, 2, int'(RefusedBase) - 1);
      drain();
    end
  endtask

  // ===========================================================================
  // Final checks
  // ===========================================================================

  function automatic void final_checks();
    int never_applied;
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_out[c].size() != 0) begin
        fail($sformatf("channel %0d: %0d requests never completed", c, chan_out[c].size()));
      end
    end
    never_applied = 0;
    foreach (reqs[i]) begin
      if (reqs[i].op == OP_WRITE && reqs[i].done && !reqs[i].link_error && reqs[i].applied != 1)
        never_applied++;
    end
    if (never_applied > 0) fail($sformatf("%0d completed WRITEs not applied once", never_applied));
    for (int d = 0; d < NumDomains; d++) begin
      if (status_expect[d].size() > 0) begin
        fail($sformatf("domain %0d: %0d good STATUS never reported", d, status_expect[d].size()));
      end
      if (host_sched_idle[d] !== 1'b1) fail($sformatf("host not idle for dst %0d at the end", d));
    end
    if (undeliverable_pulses != undeliverable_seen) begin
      fail($sformatf(
           "%0d undeliverable pulses for %0d packets back at the host",
           undeliverable_pulses,
           undeliverable_seen
           ));
    end
    if (completions == 0) fail("no request completed");
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    int    value;

    rst_async_n = 1'b1;
    rst_hold_n = 1'b1;
    cycle = 0;
    max_cycles = DefaultMaxCycles;
    errors = 0;
    first_error = "";
    test = "random";
    void'($value$plusargs("test=%s", test));
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = longint'(value);
    verbose = $test$plusargs("verbose");
    trace_links = $test$plusargs("trace_links");
    void'($value$plusargs("max_print=%d", max_print));

    wr_pct = 60;
    wlen_min = 1;
    wlen_max = MaxPayload;
    rlen_min = 1;
    rlen_max = MaxReadLen;
    gap_pct = 20;
    beat_gap_pct = 0;
    addr_base = 0;
    addr_span = 64;
    allow_link_error = 0;
    starve_bound = 4000;
    ext_enable = 1;
    directed_in_reset = 0;
    status_period = StatusPeriod;
    void'($value$plusargs("wr_pct=%d", wr_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("beat_gap_pct=%d", beat_gap_pct));
    allow_link_error = $test$plusargs("allow_link_error");
    check_response_fields = $test$plusargs("check_response_fields");

    host_cfg = '0;
    host_cfg.attempt_limit = 4'd12;
    host_cfg.response_timeout = 16'd400;
    if ($value$plusargs("attempt_limit=%d", value)) host_cfg.attempt_limit = 4'(value);
    if ($value$plusargs("timeout=%d", value)) host_cfg.response_timeout = 16'(value);
    inject_armed = 1'b0;
    arm_request = 0;
    inject_bad_id = -1;
    dom_pwr_on = '1;
    dom_pwr_on_q = '1;
    chan_host_req_valid = '0;
    chan_host_req_last = '0;
    chan_host_req_data = '0;
    for (int k = 0; k < NumLinks; k++) begin
      fault_cfg[k]  = FaultOff;
      fault_left[k] = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      chan_cur[c]   = -1;
      chan_beat[c]  = 0;
      chan_shown[c] = 0;
      chan_quota[c] = 0;
    end
    for (int d = 0; d < NumDomains; d++) begin
      dst_pause[d] = 0;
      dst_may_fail[d] = 0;
      dst_must_fail[d] = 0;
      dst_must_error[d] = 0;
      dst_order_count[d] = 0;
      dst_last_applied[d] = -1;
      idle_run[d] = 0;
      wr_count[d] = 0;
      rd_wait[d] = 0;
      need_sync[d] = 1;
      sync_open[d] = 0;
      for (int s = 0; s < 16; s++) send_count[d][s] = 0;
      link_error_pulses[d] = 0;
      status_reports[d] = 0;
    end
    for (int k = 0; k < NumStreams; k++) begin
      mon_in_pkt[k] = 0;
      busy_cycles[k] = 0;
      last_eop_cycle[k] = 0;
      min_gap[k] = 1000000;
    end
    foreach (fault_hits_op[i]) fault_hits_op[i] = 0;
    queue_watch = 0;
    queue_dst = 0;
    queue_used = 0;
    queue_runs = 0;
    queue_peak = 0;
    queue_expected = '0;
    queue_rx_in = 0;
    queue_copies = 0;
    queue_drops = 0;
    queue_drops_in_seq = 0;
    queue_execs = 0;
    queue_held = 0;
    queue_tx_rdata = 0;

    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    rst_async_n = 1'b0;
    rst_hold_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_async_n = 1'b1;
    release_req = 1;
    while (!rst_n) @(posedge clk);
    wait_cycles(5);

    case (test)
      "random": test_random();
      "dr2": test_dr2();
      "attempt_limit": test_attempt_limit();
      "power": test_power();
      "power_report": test_power_report();
      "idle_offer": test_idle_offer();
      "undeliverable": test_undeliverable();
      "bad_dst": test_bad_dst();
      "inject": test_inject();
      "reset": test_reset();
      "throughput": test_throughput();
      "codes": test_codes();
      "queue_full": test_queue_full();
      "code_lost": test_code_lost();
      "sync_fail": test_sync_fail();
      "model_cases": test_model_cases();
      "m1": test_m1();
      "m2": test_m2();
      "m3": test_m3();
      "m4": test_m4();
      "p1": test_p1();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // Let the last status changes reach the host before the counts are compared
    status_period = 0;
    wait_cycles(300);
    final_checks();
    $display(
        "summary: %0d requests, %0d completions, %0d link_error, %0d faults injected, %0d SYNC sent, %0d resends, %0d cycles",
        reqs.size(), completions, link_error_cpls, fault_hits_total, sync_sent, retries, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $error("ring test failed");
    end
    $finish;
  end

endmodule
