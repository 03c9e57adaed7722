// ============================================================================
// jlb_snet_host_chk.sv
// Assertions for the ring host
// ============================================================================

module jlb_snet_host_chk
  import jlb_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic       [NumChannels-1:0]            chan_host_req_valid,
    input logic       [NumChannels-1:0]            chan_host_req_last,
    input logic       [NumChannels-1:0][     31:0] chan_host_req_data,
    input logic       [NumChannels-1:0]            host_chan_req_ready,
    input logic       [NumChannels-1:0]            host_chan_cpl_valid,
    input chan_cpl_t  [NumChannels-1:0]            host_chan_cpl,
    input ring_flit_t                              host_ring_flit,
    input logic       [ NumDomains-1:0]            dom_pwr_on,
    input logic       [ NumDomains-1:0]            host_regs_link_error_p,
    input logic                                    host_regs_undeliverable_p,
    input logic                                    rx_trailer,
    input pkt_hdr_t                                rx_header,
    input pkt_trl_t                                rx_trl,
    input logic       [       CrcW-1:0]            rx_crc,
    input logic       [ NumDomains-1:0]            win_timeout,
    input logic       [ NumDomains-1:0][      3:0] win_head_op,
    input logic       [ NumDomains-1:0]            win_alloc_p,
    input pkt_op_e                                 win_alloc_op,
    input logic       [       LenW-1:0]            win_alloc_len,
    input logic       [            2:0]            win_alloc_chan,
    input logic       [ NumDomains-1:0]            win_take_p,
    input logic       [ NumDomains-1:0]            win_resend_ready,
    input logic       [ NumDomains-1:0][ SeqW-1:0] win_tail_seq,
    input pkt_op_e    [ NumDomains-1:0]            win_resend_op,
    input logic       [ NumDomains-1:0][ SeqW-1:0] win_resend_seq,
    input logic       [ NumDomains-1:0][ LenW-1:0] win_resend_len
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned OutstandingW = 4;

  // ==========================================================================
  // Channel handshake and request shape
  // ==========================================================================

  logic      [NumChannels-1:0]                   beat_fire;
  logic      [NumChannels-1:0]                   in_request_q;
  logic      [NumChannels-1:0][        LenW-1:0] beats_left_q;
  logic      [NumChannels-1:0][OutstandingW-1:0] outstanding_q;
  chan_cmd_t [NumChannels-1:0]                   cmd;

  assign beat_fire = chan_host_req_valid & host_chan_req_ready;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      cmd[c] = chan_cmd_t'(chan_host_req_data[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_request_q  <= '0;
      beats_left_q  <= '0;
      outstanding_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (beat_fire[c]) begin
          if (!in_request_q[c]) begin
            beats_left_q[c] <= (cmd[c].op == OP_WRITE) ? cmd[c].len : '0;
            in_request_q[c] <= (cmd[c].op == OP_WRITE) && (cmd[c].len != '0);
          end else begin
            beats_left_q[c] <= beats_left_q[c] - 1'b1;
            in_request_q[c] <= (beats_left_q[c] != LenW'(1));
          end
        end
        outstanding_q[c] <= outstanding_q[c] +
            OutstandingW'(beat_fire[c] && !in_request_q[c]) -
            OutstandingW'(host_chan_cpl_valid[c]);
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        chan_host_req_valid[c] && !host_chan_req_ready[c] |=>
        chan_host_req_valid[c] && $stable(
        chan_host_req_data[c]
    ) && $stable(
        chan_host_req_last[c]
    ))
    else $error("channel %0d dropped or changed a request beat before ready", c);

    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_chan_req_ready[c] |-> chan_host_req_valid[c])
    else $error("channel %0d ready without valid", c);

    a_cmd_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire[c] && !in_request_q[c] |->
        cmd[c].op inside {OP_WRITE, OP_READ})
    else $error("channel %0d request op is not WRITE or READ", c);

    a_write_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire[c] && !in_request_q[c] && cmd[c].op == OP_WRITE |->
        cmd[c].len != '0 && cmd[c].len <= LenW'(MaxPayload))
    else $error("channel %0d WRITE length out of range", c);

    a_last_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire[c] && !in_request_q[c] |->
        chan_host_req_last[c] == (cmd[c].op != OP_WRITE))
    else $error("channel %0d last does not match the command beat", c);

    a_last_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_fire[c] && in_request_q[c] |->
        chan_host_req_last[c] == (beats_left_q[c] == LenW'(1)))
    else $error("channel %0d last does not match len", c);

    a_cpl_has_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_chan_cpl_valid[c] |-> outstanding_q[c] != '0)
    else $error("channel %0d completion without a request", c);
  end

  a_ext_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[ExtChannel] <= OutstandingW'(1))
  else $error("external channel has more than one request outstanding");

  // ==========================================================================
  // Ring delivery
  // ==========================================================================

  // Completions carry no tag, so each channel keeps the ops of its
  // outstanding requests and every completion must match the oldest
  localparam int unsigned OpQueueDepth = 1 << OutstandingW;

  pkt_op_e [NumChannels-1:0][OpQueueDepth-1:0] op_queue_q;
  logic    [NumChannels-1:0][OutstandingW-1:0] op_wr_ptr_q;
  logic    [NumChannels-1:0][OutstandingW-1:0] op_rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wr_ptr_q <= '0;
      op_rd_ptr_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        for (int e = 0; e < OpQueueDepth; e++) op_queue_q[c][e] <= OP_WRITE;
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (beat_fire[c] && !in_request_q[c]) begin
          op_queue_q[c][op_wr_ptr_q[c]] <= cmd[c].op;
          op_wr_ptr_q[c] <= op_wr_ptr_q[c] + 1'b1;
        end
        if (host_chan_cpl_valid[c]) op_rd_ptr_q[c] <= op_rd_ptr_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_delivery
    a_cpl_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_chan_cpl_valid[c] |-> host_chan_cpl[c].op == op_queue_q[c][op_rd_ptr_q[c]])
    else $error("channel %0d completion does not match its oldest request", c);

    a_cpl_error_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_chan_cpl_valid[c] && host_chan_cpl[c].link_error |->
        host_chan_cpl[c].code == RESP_OK && host_chan_cpl[c].rdata == '0)
    else $error("channel %0d failed request carries a code or data", c);
  end

  // ==========================================================================
  // Ring output framing
  // ==========================================================================

  logic                ring_in_packet_q;
  logic     [LenW-1:0] ring_words_q;
  // verilator lint_off UNUSEDSIGNAL
  pkt_hdr_t            ring_header_q;  // op and len are checked
  // verilator lint_on UNUSEDSIGNAL
  pkt_hdr_t            ring_header;

  assign ring_header = pkt_hdr_t'(host_ring_flit.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_in_packet_q <= 1'b0;
      ring_words_q     <= '0;
      ring_header_q    <= '0;
    end else if (host_ring_flit.valid) begin
      if (host_ring_flit.sop) begin
        ring_in_packet_q <= !host_ring_flit.eop;
        ring_words_q     <= '0;
        ring_header_q    <= ring_header;
      end else if (host_ring_flit.eop) begin
        ring_in_packet_q <= 1'b0;
      end else begin
        ring_words_q <= ring_words_q + 1'b1;
      end
    end
  end

  a_ring_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid |-> host_ring_flit.sop != ring_in_packet_q)
  else $error("host ring output framing broken");

  a_ring_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid && host_ring_flit.eop && !host_ring_flit.sop |->
      ring_words_q == ((ring_header_q.op == OP_WRITE) ? ring_header_q.len : '0))
  else $error("host packet length does not match its header");

  a_ring_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid && host_ring_flit.sop |->
      ring_header.src == HostNode && ring_header.dst < NodeW'(NumDomains) &&
      ring_header.op inside {OP_WRITE, OP_READ, OP_SYNC})
  else $error("host sent a malformed request header");

  // ==========================================================================
  // Window invariants
  // ==========================================================================

  for (genvar d = 0; d < NumDomains; d++) begin : g_dom
    logic [2:0] count;
    logic [5:0] free_words;
    logic       sync_open;
    logic       alloc;
    logic       alloc_sent;

    assign count = jlb_snet_host.g_win[d].u_win.count;
    assign free_words = jlb_snet_host.g_win[d].u_win.replay_free_q;
    assign alloc = jlb_snet_host.g_win[d].u_win.tx_win_alloc_p;
    assign alloc_sent = alloc && !jlb_snet_host.tx_win_alloc.discard;
    assign sync_open  = jlb_snet_host.g_win[d].u_win.win_tx_barrier &&
        jlb_snet_host.g_win[d].u_win.slot_op_q[jlb_snet_host.g_win[d].u_win.young_slot] == OP_SYNC;

    a_window_depth :
    assert property (@(posedge clk) disable iff (!rst_n) count <= 3'(WindowDepth))
    else $error("window %0d above its depth", d);

    a_replay_words :
    assert property (@(posedge clk) disable iff (!rst_n) free_words <= 6'(ReplayWords))
    else $error("replay buffer %0d above 32 words", d);

    a_sync_alone :
    assert property (@(posedge clk) disable iff (!rst_n) sync_open |-> count == 3'd1 && !alloc_sent)
    else $error("request to %0d overlaps an outstanding SYNC", d);

    a_read_barrier :
    assert property (@(posedge clk) disable iff (!rst_n)
        jlb_snet_host.g_win[d].u_win.win_tx_barrier |-> !alloc_sent)
    else $error("request to %0d sent behind an unanswered READ or SYNC", d);

    a_no_send_unpowered :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dom_pwr_on[d] |-> !jlb_snet_host.g_win[d].u_win.tx_win_take_p)
    else $error("resend to unpowered domain %0d", d);
  end

  // ==========================================================================
  // Formal properties in simulation
  // ==========================================================================

  // A request header carries the op and length of the channel beat or the
  // window entry it was built from, so the host never alters a length
  for (genvar c = 0; c < NumChannels; c++) begin : g_header
    a_new_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_chan_req_ready[c] ##1 (host_ring_flit.valid && host_ring_flit.sop) |->
        ring_header.op == $past(cmd[c].op) && ring_header.len == $past(cmd[c].len))
    else $error("channel %0d request header differs from its command beat", c);
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_resend
    a_take_ready :
    assert property (@(posedge clk) disable iff (!rst_n) win_take_p[d] |-> win_resend_ready[d])
    else $error("resend to %0d taken while the window offers none", d);

    a_resend_header :
    assert property (@(posedge clk) disable iff (!rst_n) win_take_p[d] |=>
        host_ring_flit.valid && host_ring_flit.sop &&
        ring_header.op == $past(win_resend_op[d]) && ring_header.seq == $past(win_resend_seq[d]) &&
        ring_header.len == $past(win_resend_len[d]))
    else $error("resend header to %0d differs from its window entry", d);
  end

  a_header_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid && host_ring_flit.sop && ring_header.op != OP_SYNC |->
      $past(host_chan_req_ready != '0) || $past(win_take_p != '0))
  else $error("request header with neither a channel beat nor a resend");

  a_alloc_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_alloc_p != '0 && win_alloc_op != OP_SYNC |->
      host_chan_req_ready[win_alloc_chan] && win_alloc_op == cmd[win_alloc_chan].op &&
      win_alloc_len == cmd[win_alloc_chan].len)
  else $error("window entry differs from the command beat taken with it");

  // Each window resends the op and length allocated with the entry's seq
  localparam int unsigned SeqSpace = 1 << SeqW;

  pkt_op_e [NumDomains-1:0][SeqSpace-1:0]           alloc_op_q;
  logic    [NumDomains-1:0][SeqSpace-1:0][LenW-1:0] alloc_len_q;
  logic    [NumDomains-1:0][SeqSpace-1:0]           alloc_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_op_q   <= '{default: OP_WRITE};
      alloc_len_q  <= '0;
      alloc_seen_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        if (win_alloc_p[d]) begin
          alloc_op_q[d][win_tail_seq[d]]   <= win_alloc_op;
          alloc_len_q[d][win_tail_seq[d]]  <= win_alloc_len;
          alloc_seen_q[d][win_tail_seq[d]] <= 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_replay
    a_resend_len :
    assert property (@(posedge clk) disable iff (!rst_n) win_take_p[d] |->
        alloc_seen_q[d][win_resend_seq[d]] &&
        win_resend_op[d] == alloc_op_q[d][win_resend_seq[d]] &&
        win_resend_len[d] == alloc_len_q[d][win_resend_seq[d]])
    else $error("window %0d resend differs from its allocation", d);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic [NumDomains-1:0] dom_pwr_on_q;
  logic                  rx_crc_bad;
  logic                  timeout_write;
  logic                  timeout_read;
  logic                  timeout_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_pwr_on_q <= '0;
    end else begin
      dom_pwr_on_q <= dom_pwr_on;
    end
  end

  assign rx_crc_bad = rx_trailer && (rx_header.dst == HostNode) && (rx_crc != rx_trl.crc);

  always_comb begin
    timeout_write = 1'b0;
    timeout_read  = 1'b0;
    timeout_sync  = 1'b0;
    for (int d = 0; d < NumDomains; d++) begin
      timeout_write |= win_timeout[d] && (win_head_op[d] == OP_WRITE);
      timeout_read |= win_timeout[d] && (win_head_op[d] == OP_READ);
      timeout_sync |= win_timeout[d] && (win_head_op[d] == OP_SYNC);
    end
  end

  // Responses with a CRC error
  c_crc_status :
  cover property (@(posedge clk) disable iff (!rst_n) rx_crc_bad && (rx_header.op == OP_STATUS));
  c_crc_nack :
  cover property (@(posedge clk) disable iff (!rst_n) rx_crc_bad && (rx_header.op == OP_NACK));
  c_crc_rdata :
  cover property (@(posedge clk) disable iff (!rst_n) rx_crc_bad && (rx_header.op == OP_RDATA));

  // Response timeout with each request type oldest in its window
  c_timeout_write :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_write);
  c_timeout_read :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_read);
  c_timeout_sync :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_sync);

  // Attempt limit, undeliverable packet and a powered-down domain
  c_link_error :
  cover property (@(posedge clk) disable iff (!rst_n) host_regs_link_error_p != '0);
  c_undeliverable :
  cover property (@(posedge clk) disable iff (!rst_n) host_regs_undeliverable_p);
  c_power_loss :
  cover property (@(posedge clk) disable iff (!rst_n) (dom_pwr_on_q & ~dom_pwr_on) != '0);

endmodule

bind jlb_snet_host jlb_snet_host_chk u_jlb_snet_host_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chan_host_req_valid(chan_host_req_valid),
    .chan_host_req_last(chan_host_req_last),
    .chan_host_req_data(chan_host_req_data),
    .host_chan_req_ready(host_chan_req_ready),
    .host_chan_cpl_valid(host_chan_cpl_valid),
    .host_chan_cpl      (host_chan_cpl),
    .host_ring_flit     (host_ring_flit),
    .dom_pwr_on         (dom_pwr_on),
    .host_regs_link_error_p(host_regs_link_error_p),
    .host_regs_undeliverable_p(host_regs_undeliverable_p),
    .rx_trailer(u_rx.word_trailer),
    .rx_header(u_rx.header_q),
    .rx_trl(u_rx.trailer),
    .rx_crc(u_rx.crc_trailer),
    .win_timeout({
      g_win[3].u_win.timeout_hit,
      g_win[2].u_win.timeout_hit,
      g_win[1].u_win.timeout_hit,
      g_win[0].u_win.timeout_hit
    }),
    .win_head_op({
      g_win[3].u_win.slot_op_q[g_win[3].u_win.head_slot],
      g_win[2].u_win.slot_op_q[g_win[2].u_win.head_slot],
      g_win[1].u_win.slot_op_q[g_win[1].u_win.head_slot],
      g_win[0].u_win.slot_op_q[g_win[0].u_win.head_slot]
    }),
    .win_alloc_p(tx_win_alloc_p),
    .win_alloc_op(tx_win_alloc.op),
    .win_alloc_len(tx_win_alloc.len),
    .win_alloc_chan(tx_win_alloc.chan),
    .win_take_p(tx_win_take_p),
    .win_resend_ready(win_tx_resend_ready),
    .win_tail_seq(win_tx_tail_seq),
    .win_resend_op({
      win_tx_resend[3].op, win_tx_resend[2].op, win_tx_resend[1].op, win_tx_resend[0].op
    }),
    .win_resend_seq({
      win_tx_resend[3].seq, win_tx_resend[2].seq, win_tx_resend[1].seq, win_tx_resend[0].seq
    }),
    .win_resend_len({
      win_tx_resend[3].len, win_tx_resend[2].len, win_tx_resend[1].len, win_tx_resend[0].len
    })
);
