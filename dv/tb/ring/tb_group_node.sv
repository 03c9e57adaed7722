// =============================================================================
// tb_group_node.sv
// Behavioral ring node and endpoint link with group rules
// =============================================================================

module tb_group_node
  import jlb_pkg::*;
#(
    parameter int NodeId = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       dom_pwr_on,
    input  int         status_period,
    input  ring_flit_t ring_in_flit,
    output ring_flit_t ring_out_flit
);

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int NackSlots = 4;
  localparam int RefuseBase = 'h700;  // each node refuses 16 addresses of its own from here

  // ===========================================================================
  // Logs read by the testbench
  // ===========================================================================

  // Request number of each applied write, taken from its first payload word
  int                     group_log      [$];
  int                     unicast_log    [$];
  int                     data_errors;
  int                     gsync_applied;
  int                     bad_crc_seen;

  // ===========================================================================
  // Endpoint state
  // ===========================================================================

  logic       [ SeqW-1:0] expected;
  logic       [ SeqW-1:0] group_expected;
  bit                     status_pending;
  resp_code_e             status_code;
  int                     nack_count;
  logic       [RingW-1:0] rx_words       [$];
  bit                     rx_open;
  bit                     deliver_cur;
  bit                     remove_cur;
  int                     status_timer;
  bit                     synced;
  bit                     group_synced;

  // Test hook: the next GSYNC is held back as if it were still on the ring.
  // It is taken after hold_limit cycles, or once the STATUS that answers a
  // later GSYNC has left, whichever comes first.
  bit                     hold_gsync;
  int                     hold_limit;
  int                     hold_age;
  bit                     held;
  bit                     release_armed;
  logic       [RingW-1:0] held_words     [$];

  // Node state
  ring_flit_t             fifo           [$];
  ring_flit_t             insert_words   [$];
  bit                     inserting;
  bit                     out_open;
  ring_flit_t             out_q;

  assign ring_out_flit = out_q;

  // ===========================================================================
  // Packet helpers
  // ===========================================================================

  function automatic logic [CrcW-1:0] packet_crc(logic [RingW-1:0] words[$]);
    logic [CrcW-1:0] crc;
    crc = CrcInit;
    for (int i = 0; i < words.size() - 1; i++) crc = crc16_step(crc, words[i], RingW);
    crc = crc16_step(crc, words[words.size()-1], RingW / 2);
    return crc;
  endfunction

  function automatic int highest(logic [NodeW-1:0] mask);
    int top;
    top = -1;
    for (int i = 0; i < NumDomains; i++) if (mask[i]) top = i;
    return top;
  endfunction

  // A refusal range per node lets one member of a group refuse alone
  function automatic resp_code_e write_code(int addr, int len);
    int first;
    first = RefuseBase + 16 * NodeId;
    for (int a = addr; a < addr + len; a++) begin
      if (a >= first && a < first + 16) return RESP_REFUSED;
    end
    return RESP_OK;
  endfunction

  function automatic void merge_code(resp_code_e code);
    if (code > status_code) status_code = code;
  endfunction

  // Payload word i of request r carries r and i
  function automatic void apply_write(pkt_hdr_t hdr, logic [RingW-1:0] words[$], bit group);
    int id;
    id = int'(words[1][31:12]);
    for (int i = 0; i < int'(hdr.len); i++) begin
      if (int'(words[1+i][31:12]) != id || int'(words[1+i][11:8]) != i) data_errors++;
    end
    if (group) group_log.push_back(id);
    else unicast_log.push_back(id);
    merge_code(write_code(int'(hdr.addr), int'(hdr.len)));
  endfunction

  // ===========================================================================
  // Receive rules
  // ===========================================================================

  function automatic void receive(logic [RingW-1:0] words[$]);
    pkt_hdr_t            hdr;
    pkt_trl_t            trl;
    logic     [SeqW-1:0] distance;
    int                  payload;
    hdr = pkt_hdr_t'(words[0]);
    trl = pkt_trl_t'(words[words.size()-1]);
    payload = words.size() - 2;
    if (words.size() < 2 || packet_crc(words) != trl.crc) begin
      bad_crc_seen++;
      if (nack_count < NackSlots) nack_count++;
      return;
    end
    if (is_group_op(hdr.op)) begin
      if (!hdr.dst[NodeId]) return;
      if (payload != ((hdr.op == OP_GWRITE) ? int'(hdr.len) : 0)) return;
      if (hdr.op == OP_GWRITE && !group_synced) return;
      distance = hdr.seq - group_expected;
      if (hdr.op == OP_GSYNC) begin
        group_synced   = 1;
        group_expected = hdr.seq + 1'b1;
        gsync_applied++;
        status_pending = 1;
      end else if (distance == '0) begin
        if (hdr.len == '0) merge_code(RESP_BAD_LEN);
        else apply_write(hdr, words, 1'b1);
        group_expected = group_expected + 1'b1;
        status_pending = 1;
      end else if (distance >= SeqW'(8)) begin
        status_pending = 1;
      end
      return;
    end
    if (hdr.dst != NodeW'(NodeId)) return;
    if (payload != ((hdr.op == OP_WRITE) ? int'(hdr.len) : 0)) return;
    if (hdr.op != OP_SYNC && !synced) return;
    distance = hdr.seq - expected;
    if (hdr.op == OP_SYNC) begin
      synced = 1;
      expected = hdr.seq + 1'b1;
      status_pending = 1;
    end else if (hdr.op == OP_WRITE && distance == '0) begin
      apply_write(hdr, words, 1'b0);
      expected = expected + 1'b1;
      status_pending = 1;
    end else if (hdr.op == OP_WRITE && distance >= SeqW'(8)) begin
      status_pending = 1;
    end
  endfunction

  // NACK goes before a waiting STATUS, and both acknowledgements are taken
  // as the header leaves
  function automatic void build_response();
    pkt_hdr_t               hdr;
    resp_addr_t             ack;
    pkt_trl_t               trl;
    logic       [RingW-1:0] words[$];
    hdr = '0;
    hdr.dst = HostNode;
    hdr.src = NodeW'(NodeId);
    hdr.seq = expected;
    ack = '0;
    ack.gack = group_expected;
    hdr.addr = RegAddrW'(ack);
    trl = '0;
    if (nack_count > 0) begin
      nack_count--;
      hdr.op = OP_NACK;
      words.push_back(RingW'(hdr));
    end else begin
      hdr.op = OP_STATUS;
      hdr.len = LenW'(1);
      trl.code = status_code;
      status_pending = 0;
      status_code = RESP_OK;
      words.push_back(RingW'(hdr));
      words.push_back(RingW'(NodeId));
    end
    words.push_back(RingW'(trl));
    trl.crc = packet_crc(words);
    words[words.size()-1] = RingW'(trl);
    foreach (words[i]) begin
      insert_words.push_back('{valid: 1'b1, sop: (i == 0), eop: (i == words.size() - 1),
                             data: words[i]});
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  function automatic void endpoint_reset();
    expected = '0;
    group_expected = '0;
    synced = 0;
    group_synced = 0;
    status_pending = 0;
    status_code = RESP_OK;
    nack_count = 0;
    rx_words.delete();
    rx_open = 0;
    status_timer = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    ring_flit_t in;
    ring_flit_t out;
    pkt_hdr_t   hdr;
    pkt_hdr_t   out_hdr;
    bit         pass;
    if (!rst_n) begin
      endpoint_reset();
      fifo.delete();
      insert_words.delete();
      inserting = 0;
      out_open = 0;
      deliver_cur = 0;
      remove_cur = 0;
      out_q <= '0;
    end else begin
      in = ring_in_flit;
      if (!dom_pwr_on) endpoint_reset();

      // Delivery and removal decided on the header
      if (in.valid && in.sop) begin
        hdr = pkt_hdr_t'(in.data);
        if (is_group_op(hdr.op)) begin
          deliver_cur = dom_pwr_on && hdr.dst[NodeId];
          remove_cur  = deliver_cur && (highest(hdr.dst) == NodeId);
        end else begin
          deliver_cur = dom_pwr_on && (hdr.dst == NodeW'(NodeId));
          remove_cur  = deliver_cur;
        end
      end
      pass = in.valid && !remove_cur;
      if (in.valid && deliver_cur && dom_pwr_on) begin
        if (in.sop) begin
          rx_words.delete();
          rx_open = 1;
        end
        if (rx_open) rx_words.push_back(in.data);
        if (rx_open && in.eop) begin
          rx_open = 0;
          hdr = pkt_hdr_t'(rx_words[0]);
          if (hold_gsync && !held && hdr.op == OP_GSYNC) begin
            held_words = rx_words;
            held = 1;
            hold_gsync = 0;
            hold_age = 0;
          end else begin
            receive(rx_words);
            if (held && hdr.op == OP_GSYNC) release_armed = 1;
          end
        end
      end
      if (in.valid && in.eop) begin
        deliver_cur = 0;
        remove_cur  = 0;
      end

      if (held && ++hold_age >= hold_limit && dom_pwr_on) begin
        receive(held_words);
        held = 0;
        release_armed = 0;
      end

      // Status changes of the domain, carrying whatever acks are held
      if (status_period > 0 && dom_pwr_on) begin
        status_timer++;
        if (status_timer >= status_period) begin
          status_timer   = 0;
          status_pending = 1;
        end
      end

      // Output: insertion, then the FIFO, then passing words
      out = '0;
      if (inserting && !dom_pwr_on) begin
        out = '{valid: 1'b1, sop: 1'b0, eop: 1'b1, data: '0};
        insert_words.delete();
        inserting = 0;
        if (pass) fifo.push_back(in);
      end else if (inserting) begin
        out = insert_words.pop_front();
        if (out.eop) inserting = 0;
        if (pass) fifo.push_back(in);
      end else if (fifo.size() == 0 && !out_open && dom_pwr_on &&
                   (nack_count > 0 || status_pending)) begin
        build_response();
        inserting = 1;
        out = insert_words.pop_front();
        out_hdr = pkt_hdr_t'(out.data);
        if (release_armed && out.valid && out_hdr.op == OP_STATUS) begin
          receive(held_words);
          held = 0;
          release_armed = 0;
        end
        if (pass) fifo.push_back(in);
      end else if (fifo.size() > 0) begin
        out = fifo.pop_front();
        if (pass) fifo.push_back(in);
      end else if (pass) begin
        out = in;
      end
      if (out.valid) out_open = out.sop ? !out.eop : (out_open && !out.eop);
      out_q <= out;
    end
  end

endmodule
