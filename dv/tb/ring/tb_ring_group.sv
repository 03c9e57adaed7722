// =============================================================================
// tb_ring_group.sv
// Group packets on the ring, four nodes and endpoint links
// =============================================================================

module tb_ring_group;
  import jlb_pkg::*;
  import tb_ring_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int Streams = NumDomains + 1;  // four destinations and the group
  localparam int GroupStream = NumDomains;
  localparam int Window = 4;
  localparam int RawId = 0;  // payload id of packets built by the directed tests
  localparam int ResponseBound = 200;  // cycles from a request trailer to its response
  localparam int QuietCycles = 300;  // cycles without a response that show none was sent

  `include "tb_ring_clock.svh"

  // ===========================================================================
  // Ring, nodes, endpoint links and register models
  // ===========================================================================

  logic [NumDomains-1:0] refused_q;

  `include "tb_ring_nodes.svh"
  `include "tb_ring_links.svh"

  for (genvar d = 0; d < NumDomains; d++) begin : g_model
    // Writes at or above RefusedBase are refused, everything else is taken
    always @(posedge clk) begin
      int wait_left;
      if (!ep_rst_n[d]) begin
        ep_link_wr_code[d] <= RESP_OK;
        ep_link_rd_code[d] <= RESP_OK;
        ep_link_rd_data[d] <= '0;
        ep_link_status_req_p[d] <= 1'b0;
        refused_q[d] <= 1'b0;
        wait_left = status_period;
      end else begin
        if (link_ep_wr_valid[d]) begin
          if (link_ep_wr_last[d]) begin
            ep_link_wr_code[d] <= (refused_q[d] || link_ep_wr_addr[d] >= RefusedBase) ?
                RESP_BAD_ADDR : RESP_OK;
            refused_q[d] <= 1'b0;
          end else begin
            refused_q[d] <= refused_q[d] || (link_ep_wr_addr[d] >= RefusedBase);
          end
        end
        ep_link_status_req_p[d] <= 1'b0;
        wait_left--;
        if (status_period > 0 && wait_left <= 0) begin
          ep_link_status_req_p[d] <= 1'b1;
          wait_left = status_period / 2 + $urandom_range(status_period, 0);
        end
      end
    end

    always_comb begin
      ep_link_status[d] = '0;
      ep_link_status[d].tag = TagW'(d);
      ep_link_status[d].in_function = 1'b1;
    end
  end

  // ===========================================================================
  // Requests and failures
  // ===========================================================================

  typedef struct {
    int                               id;
    bit                               group;
    logic [NodeW-1:0]                 dst;    // destination or member mask
    pkt_op_e                          op;
    int                               seq;
    int                               addr;
    int                               len;
    logic [MaxPayload-1:0][RingW-1:0] data;
  } entry_t;

  typedef struct {
    int         src;
    pkt_op_e    op;
    int         seq;
    int         gack;
    int         addr_high;
    resp_code_e code;
    longint     time_seen;
  } response_t;

  int                    errors;
  int                    next_id;
  entry_t                requests       [int];
  entry_t                pending        [   Streams] [      $];
  entry_t                window         [   Streams] [      $];
  int                    send_from      [   Streams];
  int                    next_seq       [   Streams];
  bit                    need_sync      [   Streams];
  bit                    sync_out       [   Streams];
  int                    idle_time      [   Streams];
  int                    sync_seq;
  logic      [NodeW-1:0] sync_mask;
  bit                    counted        [NumDomains];
  int                    member_ack     [NumDomains];
  int                    expected_ids   [NumDomains] [Streams] [$];
  int                    applied_count  [NumDomains];
  int                    resend_timeout;
  bit                    streams_on;

  // Host output and return link
  logic      [RingW-1:0] tx_words       [         $];
  logic      [RingW-1:0] rx_words       [         $];
  response_t             responses      [         $];
  int                    group_returned;
  int                    group_sent;
  int                    bad_responses;
  int                    resends;
  int                    rr_next;

  // Group headers passed by their powered-down highest member, by node and
  // by header word
  logic      [RingW-1:0] passed_down      [NumDomains] [$];
  int                    passed_down_count[logic [RingW-1:0]];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1, "too many errors");
    end
  endfunction

  // ===========================================================================
  // Packet building
  // ===========================================================================

  function automatic int mask_members(logic [NodeW-1:0] mask);
    int n;
    n = 0;
    for (int d = 0; d < NumDomains; d++) n += mask[d];
    return n;
  endfunction

  function automatic int highest_member(logic [NodeW-1:0] mask);
    for (int d = NumDomains - 1; d >= 0; d--) if (mask[d]) return d;
    return -1;
  endfunction

  // Words of one request; a corrupted copy flips one trailer CRC bit
  function automatic void push_packet(entry_t e, bit corrupt);
    pkt_hdr_t hdr;
    logic [CrcW-1:0] crc;
    logic [RingW-1:0] words[$];
    hdr = '0;
    hdr.dst = e.dst;
    hdr.src = HostNode;
    hdr.op = e.op;
    hdr.seq = SeqW'(e.seq);
    hdr.len = LenW'(e.len);
    hdr.addr = RegAddrW'(e.addr);
    words.push_back(hdr);
    if (e.op inside {OP_WRITE, OP_GWRITE})
      for (int n = 0; n < e.len; n++) words.push_back(e.data[n]);
    crc = CrcInit;
    foreach (words[n]) crc = crc16_step(crc, words[n], RingW);
    crc = crc16_step(crc, {RESP_OK, 16'h0000}, RespCodeW);
    if (corrupt) crc[0] = ~crc[0];
    words.push_back({RESP_OK, crc});
    foreach (words[n]) tx_words.push_back(words[n]);
    if (e.op inside {OP_GWRITE, OP_GSYNC}) group_sent++;
  endfunction

  function automatic entry_t make_write(bit group, logic [NodeW-1:0] dst, int len, int addr);
    entry_t e;
    e.id = next_id++;
    e.group = group;
    e.dst = dst;
    e.op = group ? OP_GWRITE : OP_WRITE;
    e.seq = 0;
    e.len = len;
    e.addr = addr;
    e.data = '0;
    for (int n = 0; n < len; n++) e.data[n] = payload_word(e.id, n, 8'($urandom));
    requests[e.id] = e;
    return e;
  endfunction

  function automatic void queue_write(bit group, logic [NodeW-1:0] dst, int len, int addr);
    entry_t e;
    e = make_write(group, dst, len, addr);
    pending[group?GroupStream : int'(dst)].push_back(e);
  endfunction

  // ===========================================================================
  // Stand-in host: windows, resends and acknowledgements
  // ===========================================================================

  function automatic int stream_of(entry_t e);
    return e.group ? GroupStream : int'(e.dst);
  endfunction

  function automatic void clear_host();
    tx_words.delete();
    rx_words.delete();
    for (int s = 0; s < Streams; s++) begin
      pending[s].delete();
      window[s].delete();
      send_from[s] = 0;
      next_seq[s]  = 0;
      need_sync[s] = 1;
      sync_out[s]  = 0;
      idle_time[s] = 0;
    end
    for (int d = 0; d < NumDomains; d++) begin
      counted[d] = 0;
      member_ack[d] = 0;
      for (int s = 0; s < Streams; s++) expected_ids[d][s].delete();
    end
  endfunction

  // Members whose acknowledgement retires a group entry
  function automatic logic [NodeW-1:0] ack_members(entry_t e);
    return e.dst & dom_pwr_on;
  endfunction

  function automatic void admit(int s);
    entry_t e;
    bit group;
    group = (s == GroupStream);
    if (window[s].size() >= Window || sync_out[s] || send_from[s] != window[s].size()) return;
    if (pending[s].size() == 0) return;

    // A GSYNC goes into an empty window before a mask that names a member
    // outside the synchronized mask
    if (group && ((pending[s][0].dst & dom_pwr_on & ~sync_mask) != '0)) need_sync[s] = 1;
    if (need_sync[s]) begin
      if (window[s].size() != 0) return;
      e.id = -1;
      e.group = group;
      e.dst = group ? pending[s][0].dst : NodeW'(s);
      e.op = group ? OP_GSYNC : OP_SYNC;
      e.len = 0;
      e.addr = 0;
      e.data = '0;
      e.seq = next_seq[s];
      next_seq[s] = (next_seq[s] + 1) % 16;
      need_sync[s] = 0;
      sync_out[s] = 1;
      if (group) begin
        sync_seq  = e.seq;
        sync_mask = e.dst & dom_pwr_on;
        for (int d = 0; d < NumDomains; d++) counted[d] = 0;
      end
      window[s].push_back(e);
      return;
    end

    e = pending[s].pop_front();
    e.seq = next_seq[s];
    next_seq[s] = (next_seq[s] + 1) % 16;
    if (group) sync_mask = sync_mask & e.dst;
    requests[e.id] = e;
    for (int d = 0; d < NumDomains; d++) begin
      if (group ? (e.dst[d] && dom_pwr_on[d]) : (d == s)) expected_ids[d][s].push_back(e.id);
    end
    window[s].push_back(e);
  endfunction

  function automatic bit entry_acked(int s, entry_t e, int member);
    int distance;
    distance = (member_ack[member] - e.seq + 16) % 16;
    return counted[member] && distance >= 1 && distance <= window[s].size();
  endfunction

  function automatic void retire(int s, int count);
    for (int n = 0; n < count && window[s].size() > 0; n++) begin
      if (window[s][0].op inside {OP_SYNC, OP_GSYNC}) sync_out[s] = 0;
      void'(window[s].pop_front());
      if (send_from[s] > 0) send_from[s]--;
      idle_time[s] = 0;
    end
  endfunction

  function automatic void retire_group();
    bit done;
    while (window[GroupStream].size() > 0) begin
      done = 1;
      for (int d = 0; d < NumDomains; d++) begin
        if (ack_members(
                window[GroupStream][0]
            ) [d] && !entry_acked(
                GroupStream, window[GroupStream][0], d
            ))
          done = 0;
      end
      if (!done) break;
      retire(GroupStream, 1);
    end
  endfunction

  function automatic void resend(int s, int from);
    if (from < send_from[s]) begin
      send_from[s] = from;
      resends++;
    end
  endfunction

  // NACK and RDATA rules of the host, by the spec's Host Rules and Host Group Rules
  function automatic void take_response(response_t r);
    int s;
    int distance;
    s = r.src;
    if (r.op == OP_STATUS && window[s].size() > 0) begin
      distance = (r.seq - window[s][0].seq + 16) % 16;
      if (distance <= window[s].size()) retire(s, distance);
    end
    if (r.op == OP_NACK && window[s].size() > 0) begin
      distance = (r.seq - window[s][0].seq + 16) % 16;
      if (distance > window[s].size()) resend(s, 0);
      else resend(s, distance);
    end
    if (!counted[s] && sync_mask[s] && r.gack == (sync_seq + 1) % 16) counted[s] = 1;
    if (counted[s]) member_ack[s] = r.gack;
    if (r.op == OP_NACK && window[GroupStream].size() > 0 && ack_members(
            window[GroupStream][0]
        ) [s]) begin
      if (!counted[s]) begin
        resend(GroupStream, 0);
      end else begin
        distance = (r.gack - window[GroupStream][0].seq + 16) % 16;
        resend(GroupStream, (distance > window[GroupStream].size()) ? 0 : distance);
      end
    end
    retire_group();
  endfunction

  // ===========================================================================
  // Return link parser
  // ===========================================================================

  function automatic void parse_return(ring_flit_t flit);
    pkt_hdr_t hdr;
    logic [CrcW-1:0] crc;
    response_t r;
    resp_addr_t gfield;
    if (!flit.valid) return;
    if (flit.sop) rx_words.delete();
    rx_words.push_back(flit.data);
    if (!flit.eop) return;
    hdr = pkt_hdr_t'(rx_words[0]);
    crc = CrcInit;
    for (int n = 0; n < rx_words.size() - 1; n++) crc = crc16_step(crc, rx_words[n], RingW);
    crc = crc16_step(crc, rx_words[rx_words.size()-1], RespCodeW);
    if (crc != rx_words[rx_words.size()-1][CrcW-1:0]) begin
      bad_responses++;
      return;
    end
    if (hdr.op inside {OP_GWRITE, OP_GSYNC}) begin
      group_returned++;
      if (!passed_down_count.exists(rx_words[0]) || passed_down_count[rx_words[0]] == 0)
        fail($sformatf("group packet mask %b returned past its powered highest member", hdr.dst));
      else passed_down_count[rx_words[0]]--;
      return;
    end
    if (!(hdr.op inside {OP_STATUS, OP_NACK, OP_RDATA}) || hdr.src >= NumDomains) begin
      fail($sformatf("host received op %0h from %0d", hdr.op, hdr.src));
      return;
    end
    gfield = resp_addr_t'(hdr.addr);
    r.src = int'(hdr.src);
    r.op = hdr.op;
    r.seq = int'(hdr.seq);
    r.gack = int'(gfield.gack);
    r.addr_high = int'(gfield.reserved);
    r.code = resp_code_e'(rx_words[rx_words.size()-1][31:16]);
    r.time_seen = cycle;
    if (r.addr_high != 0) fail($sformatf("response from %0d with addr %03h", r.src, hdr.addr));
    if (hdr.op == OP_RDATA && hdr.addr != 0) fail("RDATA with a non-zero addr");
    responses.push_back(r);
    if (streams_on) take_response(r);
  endfunction

  // ===========================================================================
  // Link monitors: no group word beyond its powered highest member
  // ===========================================================================

  logic [NodeW-1:0] mon_mask [NumLinks];
  bit               mon_group[NumLinks];
  bit               mon_down [NumLinks];

  // A node decides on the header and holds that decision to the end of the
  // packet. The headers of group packets that reach their highest member
  // while it is powered down are recorded at its input, at the clock edge
  // that samples them, and only those may pass it and return to the host.
  always @(posedge clk) begin
    pkt_hdr_t hdr;
    if (!rst_n) begin
      for (int n = 0; n < NumDomains; n++) passed_down[n].delete();
      passed_down_count.delete();
    end else begin
      for (int n = 0; n < NumDomains; n++) begin
        hdr = pkt_hdr_t'(link_out[n].data);
        if (link_out[n].valid && link_out[n].sop && (hdr.op inside {OP_GWRITE, OP_GSYNC}) &&
            highest_member(hdr.dst) == n && !dom_pwr_on[n])
          passed_down[n].push_back(link_out[n].data);
      end
    end
  end

  function automatic void monitor_links();
    pkt_hdr_t hdr;
    for (int k = 1; k < NumLinks; k++) begin
      if (!link_raw[k].valid) continue;
      // Node k-1 drives link k with the words it received. A header
      // corrupted upstream can name a lower highest member, so only node
      // k-1 itself is judged.
      if (link_raw[k].sop) begin
        hdr = pkt_hdr_t'(link_raw[k].data);
        mon_group[k] = hdr.op inside {OP_GWRITE, OP_GSYNC};
        mon_mask[k] = hdr.dst;
        mon_down[k] = 0;
        if (mon_group[k] && highest_member(mon_mask[k]) == k - 1 && passed_down[k-1].size() > 0 &&
            passed_down[k-1][0] == link_raw[k].data) begin
          void'(passed_down[k-1].pop_front());
          mon_down[k] = 1;
          if (passed_down_count.exists(link_raw[k].data)) passed_down_count[link_raw[k].data]++;
          else passed_down_count[link_raw[k].data] = 1;
        end
      end
      if (mon_group[k] && highest_member(mon_mask[k]) == k - 1 && !mon_down[k])
        fail($sformatf("group packet mask %b on link %0d", mon_mask[k], k));
    end
  endfunction

  // ===========================================================================
  // Endpoint writes against the reference
  // ===========================================================================

  int wr_index[NumDomains];
  int wr_id   [NumDomains];

  function automatic void watch_endpoints();
    entry_t e;
    int id;
    int index;
    int s;
    for (int d = 0; d < NumDomains; d++) begin
      if (!ep_rst_n[d]) begin
        if (link_ep_wr_valid[d]) fail($sformatf("ep %0d: write while in reset", d));
        wr_index[d] = 0;
        continue;
      end
      if (!link_ep_wr_valid[d]) continue;
      id = payload_id(link_ep_wr_data[d]);
      index = payload_index(link_ep_wr_data[d]);
      if (id == RawId) begin
        wr_index[d] = link_ep_wr_last[d] ? 0 : wr_index[d] + 1;
        continue;
      end
      if (!requests.exists(id)) begin
        fail($sformatf("ep %0d: applied unknown request %0d", d, id));
        continue;
      end
      e = requests[id];
      s = stream_of(e);
      if (wr_index[d] == 0) begin
        wr_id[d] = id;
        if (expected_ids[d][s].size() == 0) begin
          fail($sformatf("ep %0d: applied request %0d of stream %0d, none expected", d, id, s));
        end else if (expected_ids[d][s][0] != id) begin
          fail($sformatf("ep %0d: applied request %0d, expected %0d", d, id, expected_ids[d][s][0]
               ));
        end else begin
          void'(expected_ids[d][s].pop_front());
          applied_count[d]++;
        end
      end
      if (id != wr_id[d] || index != wr_index[d])
        fail($sformatf("ep %0d: word %0d of request %0d inside request %0d", d, index, id, wr_id[d]
             ));
      if (link_ep_wr_group[d] != e.group)
        fail($sformatf("ep %0d: request %0d group flag %0d", d, id, link_ep_wr_group[d]));
      if (e.group ? !e.dst[d] : (e.dst != NodeW'(d)))
        fail($sformatf("ep %0d: applied request %0d for %b", d, id, e.dst));
      if (int'(link_ep_wr_addr[d]) != e.addr + index || link_ep_wr_data[d] != e.data[index])
        fail($sformatf("ep %0d: request %0d word %0d address or data", d, id, index));
      if (link_ep_wr_last[d] != (index == e.len - 1))
        fail($sformatf("ep %0d: request %0d last flag at word %0d", d, id, index));
      wr_index[d] = link_ep_wr_last[d] ? 0 : wr_index[d] + 1;
    end
  endfunction

  // ===========================================================================
  // Cycle process: outputs change at the falling edge
  // ===========================================================================

  ring_flit_t host_flit;
  bit         release_req;

  assign link_raw[0] = host_flit;

  int     tx_left;
  longint max_cycles;

  always @(negedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (release_req) begin
      rst_n = 1'b1;
      release_req = 0;
    end
    if (!rst_n) begin
      host_flit = '0;
      tx_left   = 0;
    end else begin
      monitor_links();
      parse_return(link_out[ReturnLink]);
      watch_endpoints();
      // A powered-down domain needs a SYNC, and a GSYNC before it is named again
      for (int d = 0; d < NumDomains; d++) begin
        if (!dom_pwr_on[d]) begin
          need_sync[d] = 1;
          sync_mask[d] = 1'b0;
        end
      end
      for (int s = 0; s < Streams; s++) begin
        if (!streams_on) break;
        admit(s);
        if (window[s].size() > 0 && ++idle_time[s] > resend_timeout) begin
          idle_time[s] = 0;
          resend(s, 0);
        end
      end
      send_word();
    end
  end

  // One word per cycle; a packet's length is known from its header
  function automatic void send_word();
    pkt_hdr_t hdr;
    host_flit = '0;
    if (tx_left == 0 && tx_words.size() == 0 && streams_on) begin
      for (int n = 0; n < Streams; n++) begin
        int s;
        s = (rr_next + n) % Streams;
        if (send_from[s] < window[s].size()) begin
          push_packet(window[s][send_from[s]], 1'b0);
          send_from[s]++;
          rr_next = (s + 1) % Streams;
          break;
        end
      end
    end
    if (tx_words.size() == 0) return;
    host_flit.valid = 1'b1;
    host_flit.data  = tx_words.pop_front();
    if (tx_left == 0) begin
      hdr = pkt_hdr_t'(host_flit.data);
      host_flit.sop = 1'b1;
      tx_left = (hdr.op inside {OP_WRITE, OP_GWRITE}) ? int'(hdr.len) + 1 : 1;
    end else begin
      tx_left--;
      host_flit.eop = (tx_left == 0);
    end
  endfunction

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic wait_cycles(int n);
    /*verilator no_inline_task*/
    repeat (n) @(negedge clk);
  endtask

  function automatic bit host_idle();
    if (tx_words.size() > 0 || tx_left > 0) return 0;
    for (int s = 0; s < Streams; s++) if (pending[s].size() > 0 || window[s].size() > 0) return 0;
    return 1;
  endfunction

  task automatic drain(int limit);
    /*verilator no_inline_task*/
    int t;
    t = 0;
    while (!host_idle() && t < limit) begin
      @(negedge clk);
      t++;
    end
    if (!host_idle()) fail($sformatf("traffic not drained in %0d cycles", limit));
    wait_cycles(QuietCycles);
  endtask

  function automatic void check_all_applied();
    for (int d = 0; d < NumDomains; d++) begin
      for (int s = 0; s < Streams; s++) begin
        if (expected_ids[d][s].size() != 0)
          fail($sformatf(
               "ep %0d: %0d requests of stream %0d never applied, first %0d",
               d,
               expected_ids[d][s].size(),
               s,
               expected_ids[d][s][0]
               ));
      end
    end
  endfunction

  function automatic logic [NodeW-1:0] random_mask();
    logic [NodeW-1:0] mask;
    do mask = NodeW'($urandom); while (mask_members(mask) < 2);
    return mask;
  endfunction

  function automatic void queue_random(int count, int group_pct);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(99, 0) < group_pct)
        queue_write(1, random_mask(), $urandom_range(MaxPayload, 1), $urandom_range(255, 0));
      else
        queue_write(0, NodeW'($urandom_range(NumDomains - 1, 0)), $urandom_range(4, 1),
                    $urandom_range(255, 0));
    end
  endfunction

  function automatic void faults_on(int rate);
    fault_cfg_t cfg;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.rate = 16'(rate);
    cfg.op_mask = OpMaskAll | 16'h0030;
    cfg.node_mask = 16'hFFFF;
    cfg.place = PlaceAny;
    for (int k = 0; k < NumLinks; k++) fault_cfg[k] = cfg;
  endfunction

  function automatic void faults_off();
    for (int k = 0; k < NumLinks; k++) fault_cfg[k] = FaultOff;
  endfunction

  // Sends one request built by hand and returns after its trailer left
  task automatic send_raw(logic [NodeW-1:0] dst, pkt_op_e op, int seq, int len, int addr,
                          bit corrupt);
    /*verilator no_inline_task*/
    entry_t e;
    e.id = RawId;
    e.group = op inside {OP_GWRITE, OP_GSYNC};
    e.dst = dst;
    e.op = op;
    e.seq = seq;
    e.len = len;
    e.addr = addr;
    e.data = '0;
    for (int n = 0; n < len; n++) e.data[n] = payload_word(RawId, n, 8'(n));
    while (tx_words.size() > 0 || tx_left > 0) @(negedge clk);
    push_packet(e, corrupt);
    while (tx_words.size() > 0 || tx_left > 0) @(negedge clk);
  endtask

  // Collects the responses of the next window of cycles
  task automatic collect(int cycles, output response_t got[$]);
    /*verilator no_inline_task*/
    int first;
    first = responses.size();
    wait_cycles(cycles);
    got.delete();
    for (int n = first; n < responses.size(); n++) got.push_back(responses[n]);
  endtask

  function automatic int count_resp(response_t got[$], int src, pkt_op_e op);
    int n;
    n = 0;
    foreach (got[i]) if (got[i].src == src && got[i].op == op) n++;
    return n;
  endfunction

  function automatic void expect_resp(response_t got[$], int src, pkt_op_e op, int seq, int gack,
                                      resp_code_e code, string step);
    bit seen;
    seen = 0;
    foreach (got[i]) begin
      if (got[i].src != src || got[i].op != op) continue;
      seen = 1;
      if (got[i].seq != seq || got[i].gack != gack || (op == OP_STATUS && got[i].code != code))
        fail($sformatf(
             "%s: ep %0d %s seq %0d gack %0d code %0h, expected %0d %0d %0h",
             step,
             src,
             op_name(
                 op
             ),
             got[i].seq,
             got[i].gack,
             got[i].code,
             seq,
             gack,
             code
             ));
    end
    if (!seen) fail($sformatf("%s: no %s from ep %0d", step, op_name(op), src));
  endfunction

  function automatic void expect_none(response_t got[$], string step);
    if (got.size() != 0)
      fail($sformatf(
           "%s: %0d responses, first %s from %0d", step, got.size(), op_name(got[0].op), got[0].src
           ));
  endfunction

  int raw_applied[NumDomains];

  // Words seen at one node, recorded while a test asks for them
  int         watch_node;
  bit         watch_on;
  ring_flit_t watch_in [$];
  ring_flit_t watch_rx [$];
  ring_flit_t watch_out[$];

  always @(negedge clk) begin
    if (watch_on) begin
      if (link_out[watch_node].valid) watch_in.push_back(link_out[watch_node]);
      if (node_ep_rx_flit[watch_node].valid) watch_rx.push_back(node_ep_rx_flit[watch_node]);
      if (link_raw[watch_node+1].valid) watch_out.push_back(link_raw[watch_node+1]);
    end
  end

  function automatic logic [MaxPayload-1:0][RingW-1:0] raw_payload(int len);
    logic [MaxPayload-1:0][RingW-1:0] data;
    data = '0;
    for (int n = 0; n < len; n++) data[n] = payload_word(RawId, n, 8'(n));
    return data;
  endfunction

  // Splits recorded words into packets, fails on broken framing, and returns
  // the copies of the packet with the given header
  function automatic void split_packets(ring_flit_t words[$], logic [RingW-1:0] header,
                                        string where, output int copies,
                                        output ring_flit_t copy[$]);
    ring_flit_t packet[$];
    bit open;
    copies = 0;
    copy.delete();
    open = 0;
    foreach (words[i]) begin
      if (words[i].sop == open) begin
        fail($sformatf("%s: framing broken at word %0d", where, i));
        return;
      end
      if (words[i].sop) packet.delete();
      packet.push_back(words[i]);
      open = !words[i].eop;
      if (words[i].eop && packet[0].data == header) begin
        copies++;
        copy = packet;
      end
    end
    if (open) fail($sformatf("%s: packet left open", where));
  endfunction

  function automatic bit same_words(ring_flit_t packet[$], logic [RingW-1:0] words[$]);
    if (packet.size() != words.size()) return 0;
    foreach (packet[i]) if (packet[i].data != words[i]) return 0;
    return 1;
  endfunction

  always @(negedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (ep_rst_n[d] && link_ep_wr_valid[d] && link_ep_wr_last[d] && payload_id(
              link_ep_wr_data[d]
          ) == RawId)
        raw_applied[d]++;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Receive rules of one group sequence space, step by step, with members 1
  // and 2 and the other two endpoints outside the group
  task automatic test_rules();
    /*verilator no_inline_task*/
    response_t got[$];
    int applied_before[NumDomains];

    // GSYNC opens the space at 5 and needs no earlier SYNC
    send_raw(4'b0110, OP_GSYNC, 5, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 6, RESP_OK, "GSYNC");
    expect_resp(got, 2, OP_STATUS, 0, 6, RESP_OK, "GSYNC");
    if (count_resp(got, 0, OP_STATUS) + count_resp(got, 3, OP_STATUS) != 0)
      fail("GSYNC answered by an endpoint outside the mask");

    // In sequence: applied by both members
    applied_before = raw_applied;
    send_raw(4'b0110, OP_GWRITE, 6, 3, 11'h040, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 7, RESP_OK, "GWRITE 6");
    expect_resp(got, 2, OP_STATUS, 0, 7, RESP_OK, "GWRITE 6");
    for (int d = 0; d < NumDomains; d++)
      if (raw_applied[d] - applied_before[d] != ((d == 1 || d == 2) ? 1 : 0))
        fail($sformatf("GWRITE 6: ep %0d applied %0d", d, raw_applied[d] - applied_before[d]));

    // Duplicate: acknowledged with RESP_OK, not applied
    applied_before = raw_applied;
    send_raw(4'b0110, OP_GWRITE, 6, 3, 11'h040, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 7, RESP_OK, "duplicate GWRITE 6");
    expect_resp(got, 2, OP_STATUS, 0, 7, RESP_OK, "duplicate GWRITE 6");
    if (raw_applied != applied_before) fail("duplicate GWRITE applied");

    // Out of sequence: dropped without a response
    send_raw(4'b0110, OP_GWRITE, 9, 2, 11'h040, 0);
    collect(QuietCycles, got);
    expect_none(got, "GWRITE 9 out of sequence");
    if (raw_applied != applied_before) fail("out-of-sequence GWRITE applied");

    // A refused word gives its code in the STATUS of the GWRITE
    send_raw(4'b0110, OP_GWRITE, 7, 2, RefusedBase - 1, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 8, RESP_BAD_ADDR, "refused GWRITE 7");
    expect_resp(got, 2, OP_STATUS, 0, 8, RESP_BAD_ADDR, "refused GWRITE 7");

    // Bad CRC: NACK from both members with both acknowledgements
    send_raw(4'b0110, OP_GWRITE, 8, 1, 11'h040, 1);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_NACK, 0, 8, RESP_OK, "corrupted GWRITE 8");
    expect_resp(got, 2, OP_NACK, 0, 8, RESP_OK, "corrupted GWRITE 8");

    // The per-destination space is separate: SYNC 12 to node 2, then a
    // WRITE 12, then a GWRITE 8 and a corrupted WRITE
    send_raw(4'b0010, OP_SYNC, 12, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_STATUS, 13, 8, RESP_OK, "SYNC 12");
    send_raw(4'b0010, OP_WRITE, 13, 1, 11'h050, 0);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_STATUS, 14, 8, RESP_OK, "WRITE 13");
    send_raw(4'b0110, OP_GWRITE, 8, 1, 11'h041, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 9, RESP_OK, "GWRITE 8");
    expect_resp(got, 2, OP_STATUS, 14, 9, RESP_OK, "GWRITE 8");
    send_raw(4'b0010, OP_WRITE, 14, 1, 11'h050, 1);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_NACK, 14, 9, RESP_OK, "corrupted WRITE 14");

    // Not a member: a GWRITE of mask 0110 delivered nowhere else, and a
    // GSYNC of a mask that leaves node 1 out does not move node 1
    send_raw(4'b1001, OP_GSYNC, 0, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 0, OP_STATUS, 0, 1, RESP_OK, "GSYNC 0 to 1001");
    expect_resp(got, 3, OP_STATUS, 0, 1, RESP_OK, "GSYNC 0 to 1001");
    if (count_resp(got, 1, OP_STATUS) + count_resp(got, 2, OP_STATUS) != 0)
      fail("GSYNC to 1001 answered by node 1 or 2");
    send_raw(4'b0110, OP_GWRITE, 9, 1, 11'h042, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 10, RESP_OK, "GWRITE 9 after the other GSYNC");
    expect_resp(got, 2, OP_STATUS, 14, 10, RESP_OK, "GWRITE 9 after the other GSYNC");

    // Zero-length GWRITE completes with RESP_BAD_LEN and moves the space
    send_raw(4'b0110, OP_GWRITE, 10, 0, 11'h040, 0);
    collect(ResponseBound, got);
    expect_resp(got, 1, OP_STATUS, 0, 11, RESP_BAD_LEN, "GWRITE 10 of length 0");
    expect_resp(got, 2, OP_STATUS, 14, 11, RESP_BAD_LEN, "GWRITE 10 of length 0");
  endtask

  // Group and per-destination streams together, with or without corruption
  task automatic test_random(int count, int group_pct, int rate);
    /*verilator no_inline_task*/
    streams_on = 1;
    if (rate > 0) faults_on(rate);
    queue_random(count, group_pct);
    drain(400000);
    faults_off();
    drain(100000);
    check_all_applied();
  endtask

  // Highest member powered down: the packet returns to the host. Lower
  // member powered down: passed without delivery.
  task automatic test_power();
    /*verilator no_inline_task*/
    streams_on = 1;
    dom_pwr_on = 4'b0111;
    wait_cycles(10);
    for (int n = 0; n < 12; n++) queue_write(1, 4'b1010, $urandom_range(8, 1), 16 * n);
    drain(100000);
    if (group_returned < 12)
      fail($sformatf("%0d group packets returned, expected 12 at least", group_returned));
    dom_pwr_on = 4'b1101;
    wait_cycles(10);
    for (int n = 0; n < 12; n++) queue_write(1, 4'b0110, $urandom_range(8, 1), 16 * n);
    for (int n = 0; n < 12; n++) queue_write(1, 4'b1011, $urandom_range(8, 1), 16 * n);
    drain(100000);
    dom_pwr_on = 4'b1111;
    wait_cycles(10);
    queue_random(100, 60);
    drain(200000);
    check_all_applied();
  endtask

  // Reset in mid-traffic, then a GSYNC header in the first cycle after it
  task automatic test_reset();
    /*verilator no_inline_task*/
    response_t got[$];
    streams_on = 1;
    faults_on(1500);
    queue_random(200, 60);
    wait_cycles($urandom_range(3000, 800));
    faults_off();
    @(negedge clk);
    rst_n = 1'b0;
    streams_on = 0;
    clear_host();
    sync_mask = '0;
    wait_cycles(5);
    // release and first header at the same edge
    push_packet(
        '{
            id: RawId,
            group: 1,
            dst: 4'b1011,
            op: OP_GSYNC,
            seq: 3,
            len: 0,
            addr: 0,
            data: '0
        },
        1'b0);
    release_req = 1;
    collect(ResponseBound, got);
    expect_resp(got, 0, OP_STATUS, 0, 4, RESP_OK, "GSYNC at the first cycle after reset");
    expect_resp(got, 1, OP_STATUS, 0, 4, RESP_OK, "GSYNC at the first cycle after reset");
    expect_resp(got, 3, OP_STATUS, 0, 4, RESP_OK, "GSYNC at the first cycle after reset");
    clear_host();
    sync_mask = '0;
    next_seq[GroupStream] = 4;
    streams_on = 1;
    queue_random(150, 60);
    drain(200000);
    check_all_applied();
  endtask

  // Sends a copy of a request and drops the power of one endpoint for a
  // cycle while the copy is on the ring ahead of it
  task automatic send_across_blip(int node, logic [NodeW-1:0] dst, pkt_op_e op, int seq, int len,
                                  int addr);
    /*verilator no_inline_task*/
    entry_t e;
    e.id = RawId;
    e.group = op inside {OP_GWRITE, OP_GSYNC};
    e.dst = dst;
    e.op = op;
    e.seq = seq;
    e.len = len;
    e.addr = addr;
    e.data = '0;
    for (int n = 0; n < len; n++) e.data[n] = payload_word(RawId, n, 8'(n));
    while (tx_words.size() > 0 || tx_left > 0) @(negedge clk);
    push_packet(e, 1'b0);
    @(negedge clk);
    if (!link_raw[0].valid || !link_raw[0].sop) fail("copy not on the ring at the power loss");
    dom_pwr_on[node] = 1'b0;
    @(negedge clk);
    dom_pwr_on[node] = 1'b1;
    while (tx_words.size() > 0 || tx_left > 0) @(negedge clk);
  endtask

  // G-1: a GWRITE and a WRITE of seq 0 applied before a power loss of their
  // endpoint, and their resent copies on the ring while the power drops for
  // one cycle. Each is applied once.
  task automatic test_g1();
    /*verilator no_inline_task*/
    response_t got[$];
    int applied_before[NumDomains];

    send_raw(4'b1000, OP_GSYNC, 15, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 3, OP_STATUS, 0, 0, RESP_OK, "GSYNC 15");
    applied_before = raw_applied;
    send_raw(4'b1000, OP_GWRITE, 0, 2, 11'h040, 0);
    collect(ResponseBound, got);
    expect_resp(got, 3, OP_STATUS, 0, 1, RESP_OK, "GWRITE 0");
    if (raw_applied[3] - applied_before[3] != 1) fail("GWRITE 0 not applied");

    // Resent GWRITE 0 meets the reset endpoint
    applied_before = raw_applied;
    send_across_blip(3, 4'b1000, OP_GWRITE, 0, 2, 11'h040);
    collect(QuietCycles, got);
    expect_none(got, "resent GWRITE 0 after the power loss");
    if (raw_applied != applied_before) fail("resent GWRITE 0 applied a second time");

    // The group stream starts again at the next GSYNC
    send_raw(4'b1000, OP_GSYNC, 1, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 3, OP_STATUS, 0, 2, RESP_OK, "GSYNC 1 after the power loss");
    send_raw(4'b1000, OP_GWRITE, 2, 1, 11'h044, 0);
    collect(ResponseBound, got);
    expect_resp(got, 3, OP_STATUS, 0, 3, RESP_OK, "GWRITE 2 after the power loss");
    if (raw_applied[3] - applied_before[3] != 1) fail("GWRITE 2 not applied once");

    // The same for a WRITE of seq 0 on node 2
    send_raw(4'b0010, OP_SYNC, 15, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_STATUS, 0, 0, RESP_OK, "SYNC 15");
    applied_before = raw_applied;
    send_raw(4'b0010, OP_WRITE, 0, 3, 11'h050, 0);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_STATUS, 1, 0, RESP_OK, "WRITE 0");
    if (raw_applied[2] - applied_before[2] != 1) fail("WRITE 0 not applied");
    applied_before = raw_applied;
    send_across_blip(2, 4'b0010, OP_WRITE, 0, 3, 11'h050);
    collect(QuietCycles, got);
    expect_none(got, "resent WRITE 0 after the power loss");
    if (raw_applied != applied_before) fail("resent WRITE 0 applied a second time");
    send_raw(4'b0010, OP_SYNC, 1, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 2, OP_STATUS, 2, 0, RESP_OK, "SYNC 1 after the power loss");
  endtask

  // An endpoint out of reset takes no WRITE, READ or GWRITE before its
  // first SYNC or GSYNC, and still answers a bad CRC with NACK
  task automatic test_unsynced();
    /*verilator no_inline_task*/
    response_t got[$];
    int applied_before[NumDomains];

    applied_before = raw_applied;
    send_raw(4'd0, OP_WRITE, 0, 2, 11'h040, 0);
    send_raw(4'd0, OP_READ, 1, 2, 11'h040, 0);
    send_raw(4'b0011, OP_GWRITE, 0, 2, 11'h048, 0);
    collect(QuietCycles, got);
    expect_none(got, "requests before the first SYNC");
    if (raw_applied != applied_before) fail("request applied before the first SYNC");

    send_raw(4'd0, OP_WRITE, 0, 1, 11'h040, 1);
    collect(ResponseBound, got);
    expect_resp(got, 0, OP_NACK, 0, 0, RESP_OK, "corrupted WRITE before the first SYNC");

    // A SYNC opens the per-destination stream only
    send_raw(4'd0, OP_SYNC, 7, 0, 0, 0);
    collect(ResponseBound, got);
    expect_resp(got, 0, OP_STATUS, 8, 0, RESP_OK, "SYNC 7");
    send_raw(4'b0001, OP_GWRITE, 0, 1, 11'h048, 0);
    collect(QuietCycles, got);
    expect_none(got, "GWRITE after SYNC, before the first GSYNC");
    send_raw(4'd0, OP_WRITE, 8, 1, 11'h040, 0);
    collect(ResponseBound, got);
    expect_resp(got, 0, OP_STATUS, 9, 0, RESP_OK, "WRITE 8 after SYNC 7");
    if (raw_applied[0] - applied_before[0] != 1) fail("WRITE 8 not applied once");
    if (raw_applied[1] != applied_before[1]) fail("GWRITE applied by node 1 before its GSYNC");
  endtask

  // dom_pwr_on of one member falls for 1 to 30 cycles (or, with rise set,
  // rises for 1 to 30 cycles from a powered-down state) inside a GWRITE
  // whose header has reached the member. The node keeps the header's decision to the end of the packet:
  // the whole packet is delivered, passed or removed as its header was, the
  // ring stays framed and the next packets reach every member.
  task automatic test_power_inside(bit rise);
    /*verilator no_inline_task*/
    logic [NodeW-1:0] masks      [$];
    int               victims    [$];
    response_t        got        [$];
    int               applied_before[NumDomains];
    logic [RingW-1:0] sent       [$];
    ring_flit_t       copy       [$];
    logic [NodeW-1:0] mask;
    int               victim;
    bit               highest;
    bit               deliver;
    bit               remove;
    int               len;
    int               at;
    int               dur;
    int               returned_before;
    int               responses_first;
    int               copies;
    int               seen;
    int               t;
    string            step;

    // Victims on the nodes fed by another node, four highest and four lower
    // members
    masks   = '{4'b0110, 4'b1010, 4'b0011, 4'b1111, 4'b0110, 4'b1110, 4'b1011, 4'b1111};
    victims = '{2, 3, 1, 3, 1, 2, 1, 2};

    foreach (masks[p]) begin
      for (int placement = 0; placement < 9; placement++) begin
        mask    = masks[p];
        victim  = victims[p];
        highest = highest_member(mask) == victim;
        len     = $urandom_range(MaxPayload, 4);
        case (placement % 3)
          0: at = 1;
          1: at = $urandom_range(len, 2);
          default: at = len + 1;
        endcase
        case (placement / 3)
          0: dur = 1;
          1: dur = $urandom_range(29, 2);
          default: dur = 30;
        endcase
        deliver = !rise;
        remove  = !rise && highest;
        step = $sformatf("mask %b, node %0d %s at word %0d of %0d for %0d cycles", mask, victim,
                         rise ? "powered up" : "powered down", at, len + 2, dur);

        // Group stream opened with the victim powered as at the header
        dom_pwr_on = '1;
        dom_pwr_on[victim] = !rise;
        wait_cycles(4);
        send_raw(mask, OP_GSYNC, 0, 0, 0, 0);
        collect(ResponseBound, got);
        for (int d = 0; d < NumDomains; d++)
          if (mask[d] && dom_pwr_on[d]) expect_resp(got, d, OP_STATUS, 0, 1, RESP_OK, step);

        // GWRITE 1 with the power change inside it at the victim
        applied_before = raw_applied;
        returned_before = group_returned;
        responses_first = responses.size();
        watch_in.delete();
        watch_rx.delete();
        watch_out.delete();
        watch_node = victim;
        watch_on = 1;
        push_packet(
            '{
                id: RawId,
                group: 1,
                dst: mask,
                op: OP_GWRITE,
                seq: 1,
                len: len,
                addr: 'h040,
                data: raw_payload(len)
            },
            1'b0);
        sent = tx_words;
        t = 0;
        while (!(link_out[victim].valid && link_out[victim].sop && link_out[victim].data == sent[0]))
        begin
          @(negedge clk);
          if (++t > ResponseBound) break;
        end
        if (t > ResponseBound) begin
          fail($sformatf("%s: header never reached the node", step));
          watch_on = 0;
          continue;
        end
        seen = 0;
        while (seen < at) begin
          @(negedge clk);
          if (link_out[victim].valid) seen++;
        end
        dom_pwr_on[victim] = rise;
        wait_cycles(dur);
        dom_pwr_on[victim] = !rise;
        wait_cycles(ResponseBound);
        watch_on = 0;
        got.delete();
        for (int n = responses_first; n < responses.size(); n++) got.push_back(responses[n]);

        // The packet at the victim's input, endpoint port and output
        split_packets(watch_in, sent[0], $sformatf("%s: input", step), copies, copy);
        if (copies != 1 || !same_words(copy, sent))
          fail($sformatf("%s: %0d copies at the input, expected the packet sent", step, copies));
        split_packets(watch_rx, sent[0], $sformatf("%s: endpoint port", step), copies, copy);
        if (watch_rx.size() != (deliver ? sent.size() : 0))
          fail($sformatf("%s: %0d words delivered, expected %0d", step, watch_rx.size(),
                         deliver ? sent.size() : 0));
        else if (deliver && (copies != 1 || !same_words(copy, sent)))
          fail($sformatf("%s: delivered words differ from the packet sent", step));
        split_packets(watch_out, sent[0], $sformatf("%s: output", step), copies, copy);
        if (copies != int'(!remove))
          fail($sformatf("%s: %0d copies passed, expected %0d", step, copies, !remove));
        else if (!remove && !same_words(copy, sent))
          fail($sformatf("%s: passed words differ from the packet sent", step));
        if (group_returned - returned_before != ((rise && highest) ? 1 : 0))
          fail($sformatf("%s: %0d copies returned to the host", step,
                         group_returned - returned_before));

        // Every other member applies the write. The victim's endpoint, in
        // reset at the header or inside the packet, answers nothing.
        for (int d = 0; d < NumDomains; d++) begin
          if (mask[d] && d != victim) begin
            expect_resp(got, d, OP_STATUS, 0, 2, RESP_OK, step);
            if (raw_applied[d] - applied_before[d] != 1)
              fail($sformatf("%s: ep %0d applied %0d", step, d, raw_applied[d] - applied_before[d]));
          end else if (raw_applied[d] != applied_before[d]) begin
            fail($sformatf("%s: ep %0d applied %0d", step, d, raw_applied[d] - applied_before[d]));
          end
        end
        if (count_resp(got, victim, OP_STATUS) + count_resp(got, victim, OP_NACK) != 0)
          fail($sformatf("%s: victim answered", step));

        // Next packets reach every member
        dom_pwr_on = '1;
        wait_cycles(4);
        applied_before = raw_applied;
        send_raw(mask, OP_GSYNC, 5, 0, 0, 0);
        collect(ResponseBound, got);
        for (int d = 0; d < NumDomains; d++)
          if (mask[d]) expect_resp(got, d, OP_STATUS, 0, 6, RESP_OK, {step, ", next GSYNC"});
        send_raw(mask, OP_GWRITE, 6, 3, 11'h048, 0);
        collect(ResponseBound, got);
        for (int d = 0; d < NumDomains; d++) begin
          if (mask[d]) expect_resp(got, d, OP_STATUS, 0, 7, RESP_OK, {step, ", next GWRITE"});
          if (raw_applied[d] - applied_before[d] != int'(mask[d]))
            fail($sformatf("%s, next GWRITE: ep %0d applied %0d", step, d,
                           raw_applied[d] - applied_before[d]));
        end
        if (got.size() != mask_members(mask))
          fail($sformatf("%s, next GWRITE: %0d responses", step, got.size()));
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    string power_edge;
    int count;
    int rate;
    int group_pct;
    errors = 0;
    cycle = 0;
    next_id = 1;
    group_returned = 0;
    group_sent = 0;
    bad_responses = 0;
    resends = 0;
    rr_next = 0;
    streams_on = 0;
    host_flit = '0;
    release_req = 0;
    sync_mask = '0;
    tx_left = 0;
    watch_on = 0;
    watch_node = 0;
    faults_off();
    clear_host();
    for (int d = 0; d < NumDomains; d++) begin
      applied_count[d] = 0;
      raw_applied[d] = 0;
      wr_index[d] = 0;
    end
    for (int k = 0; k < NumLinks; k++) begin
      mon_group[k] = 0;
      mon_down[k]  = 0;
    end
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("edge=%s", power_edge)) power_edge = "fall";
    if (!$value$plusargs("count=%d", count)) count = 300;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("group_pct=%d", group_pct)) group_pct = 60;
    if (!$value$plusargs("timeout=%d", resend_timeout)) resend_timeout = 400;
    if (!$value$plusargs("status_period=%d", status_period)) status_period = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    dom_pwr_on = '1;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test)
      "rules":    test_rules();
      "random":   test_random(count, group_pct, rate);
      "power":    test_power();
      "reset":    test_reset();
      "g1":       test_g1();
      "unsynced": test_unsynced();
      "power_inside": test_power_inside(power_edge == "rise");
      default:    fail($sformatf("unknown test %s", test));
    endcase

    $display("group packets sent %0d, returned %0d, resends %0d, bad responses %0d", group_sent,
             group_returned, resends, bad_responses);
    for (int d = 0; d < NumDomains; d++)
    $display("ep %0d: %0d requests applied", d, applied_count[d]);
    if (!(test inside {"rules", "g1", "unsynced", "power_inside"}) &&
        applied_count[0] + applied_count[1] + applied_count[2] + applied_count[3] == 0)
      fail("no request applied");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
