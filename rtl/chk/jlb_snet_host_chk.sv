// ============================================================================
// jlb_snet_host_chk.sv
// Assertions for the ring host
// ============================================================================

module jlb_snet_host_chk
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic       [NumChannels-1:0]           chan_host_req_valid,
    input logic       [NumChannels-1:0]           chan_host_req_last,
    input logic       [NumChannels-1:0][    31:0] chan_host_req_data,
    input logic       [NumChannels-1:0]           host_chan_req_ready,
    input logic       [NumChannels-1:0]           host_chan_cpl_valid,
    input chan_cpl_t  [NumChannels-1:0]           host_chan_cpl,
    input ring_flit_t                             host_ring_flit,
    input logic       [ NumDomains-1:0]           dom_pwr_on,
    input logic       [ NumDomains-1:0]           host_regs_link_error_p,
    input logic                                   host_regs_undeliverable_p,
    input logic                                   host_regs_group_link_error_p,
    input logic       [ NumDomains-1:0]           host_sched_idle,
    input logic                                   host_sched_group_idle,
    input logic                                   rx_trailer,
    input pkt_hdr_t                               rx_header,
    input pkt_trl_t                               rx_trl,
    input logic       [       CrcW-1:0]           rx_crc,
    input logic       [ NumDomains-1:0]           win_timeout,
    input logic       [ NumDomains-1:0][     3:0] win_head_op,
    input logic       [    NumDest-1:0]           win_alloc_p,
    input pkt_op_e                                win_alloc_op,
    input logic       [       LenW-1:0]           win_alloc_len,
    input logic       [            2:0]           win_alloc_chan,
    input logic       [    NumDest-1:0]           win_take_p,
    input logic       [    NumDest-1:0]           win_resend_ready,
    input logic       [    NumDest-1:0][SeqW-1:0] win_tail_seq,
    input pkt_op_e    [    NumDest-1:0]           win_resend_op,
    input logic       [    NumDest-1:0][SeqW-1:0] win_resend_seq,
    input logic       [    NumDest-1:0][LenW-1:0] win_resend_len,
    input logic       [   TimeoutW-1:0]           cfg_response_timeout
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
      ring_words_q == ((ring_header_q.op inside {OP_WRITE, OP_GWRITE}) ? ring_header_q.len : '0))
  else $error("host packet length does not match its header");

  a_ring_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid && host_ring_flit.sop |->
      ring_header.src == HostNode &&
      (is_group_op(
      ring_header.op
  ) ? (ring_header.dst != '0) :
      (ring_header.dst < NodeW'(NumDomains) && ring_header.op inside {OP_WRITE, OP_READ, OP_SYNC})))
  else $error("host sent a malformed request header");

  // ==========================================================================
  // Window invariants
  // ==========================================================================

  for (genvar d = 0; d < NumDest; d++) begin : g_dom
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
        !jlb_snet_host.g_win[d].u_win.dom_pwr_on |-> !jlb_snet_host.g_win[d].u_win.tx_win_take_p)
    else $error("resend to unpowered window %0d", d);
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
        ring_header.op == ((c == GroupChannel) ? OP_GWRITE : $past(
        cmd[c].op
    )) && ring_header.len == $past(
        cmd[c].len
    ))
    else $error("channel %0d request header differs from its command beat", c);
  end

  for (genvar d = 0; d < NumDest; d++) begin : g_resend
    a_take_ready :
    assert property (@(posedge clk) disable iff (!rst_n) win_take_p[d] |-> win_resend_ready[d])
    else $error("resend to %0d taken while the window offers none", d);

    a_resend_header :
    assert property (@(posedge clk) disable iff (!rst_n) win_take_p[d] |=>
        host_ring_flit.valid && host_ring_flit.sop &&
        ring_header.op == ((d == GroupDest) ? (($past(
        win_resend_op[d]
    ) == OP_SYNC) ? OP_GSYNC : OP_GWRITE) : $past(
        win_resend_op[d]
    )) && ring_header.seq == $past(
        win_resend_seq[d]
    ) && ring_header.len == $past(
        win_resend_len[d]
    ))
    else $error("resend header to %0d differs from its window entry", d);
  end

  a_header_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ring_flit.valid && host_ring_flit.sop && !(ring_header.op inside {OP_SYNC, OP_GSYNC}) |->
      $past(
      host_chan_req_ready != '0
  ) || $past(
      win_take_p != '0
  ))
  else $error("request header with neither a channel beat nor a resend");

  a_alloc_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_alloc_p != '0 && win_alloc_op != OP_SYNC |->
      host_chan_req_ready[win_alloc_chan] && win_alloc_op == cmd[win_alloc_chan].op &&
      win_alloc_len == cmd[win_alloc_chan].len)
  else $error("window entry differs from the command beat taken with it");

  // Each window resends the op and length allocated with the entry's seq
  localparam int unsigned SeqSpace = 1 << SeqW;

  pkt_op_e [NumDest-1:0][SeqSpace-1:0]           alloc_op_q;
  logic    [NumDest-1:0][SeqSpace-1:0][LenW-1:0] alloc_len_q;
  logic    [NumDest-1:0][SeqSpace-1:0]           alloc_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_op_q   <= '{default: OP_WRITE};
      alloc_len_q  <= '0;
      alloc_seen_q <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (win_alloc_p[d]) begin
          alloc_op_q[d][win_tail_seq[d]]   <= win_alloc_op;
          alloc_len_q[d][win_tail_seq[d]]  <= win_alloc_len;
          alloc_seen_q[d][win_tail_seq[d]] <= 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < NumDest; d++) begin : g_replay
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

  // ==========================================================================
  // Group window
  // ==========================================================================

  localparam int unsigned G = GroupDest;

  logic                                       grp_alloc;
  logic                                       grp_alloc_sent;
  logic                                       grp_alloc_sync;
  logic                                       grp_retire;
  logic                                       grp_flushing;
  logic      [      SeqW-1:0]                 grp_head;
  logic      [      SeqW-1:0]                 grp_tail;
  logic      [NumDomains-1:0]                 grp_members;
  logic      [NumDomains-1:0]                 grp_alloc_mask;
  logic      [NumDomains-1:0]                 grp_rsp_status;
  host_rsp_t                                  grp_rsp;
  logic      [NumDomains-1:0]                 synced_q;
  logic      [NumDomains-1:0]                 last_mask_q;
  logic                                       gsync_after_reset_q;
  logic                                       gsync_after_fail_q;
  logic      [  SeqSpace-1:0][NumDomains-1:0] entry_mask_q;
  logic      [  SeqSpace-1:0][NumDomains-1:0] entry_acked_q;

  assign grp_alloc      = win_alloc_p[G];
  assign grp_alloc_sent = grp_alloc && !jlb_snet_host.tx_win_alloc.discard;
  assign grp_alloc_sync = grp_alloc_sent && (win_alloc_op == OP_SYNC);
  assign grp_alloc_mask = jlb_snet_host.tx_win_alloc.mask;
  assign grp_retire     = jlb_snet_host.g_win[G].u_win.retire;
  assign grp_flushing   = jlb_snet_host.g_win[G].u_win.flushing;
  assign grp_head       = jlb_snet_host.g_win[G].u_win.head_seq_q;
  assign grp_tail       = jlb_snet_host.g_win[G].u_win.tail_seq_q;
  assign grp_members    = jlb_snet_host.g_win[G].u_win.win_tx_members;
  assign grp_rsp        = jlb_snet_host.rx_win_rsp;
  assign grp_rsp_status = jlb_snet_host.rx_dom_rsp_p & {NumDomains{grp_rsp.op == OP_STATUS}};

  // The checker's own synchronized mask, from the GSYNC and the requests sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q <= '0;
    end else if (host_regs_group_link_error_p) begin
      synced_q <= '0;
    end else if (grp_alloc_sent) begin
      synced_q <= grp_alloc_mask & dom_pwr_on;
    end else begin
      synced_q <= synced_q & dom_pwr_on;
    end
  end

  // Member acknowledgements seen by the checker, entry by entry: a STATUS
  // from a member acknowledges every entry it passes within the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_mask_q  <= '0;
      entry_acked_q <= '0;
    end else begin
      for (int e = 0; e < SeqSpace; e++) begin
        logic [SeqW-1:0] pos;
        logic [SeqW-1:0] reach;
        pos   = SeqW'(e) - grp_head;
        reach = grp_rsp.gack - grp_head;
        if (grp_alloc && grp_tail == SeqW'(e)) begin
          entry_mask_q[e]  <= grp_alloc_mask;
          entry_acked_q[e] <= '0;
        end else if (pos < SeqW'(grp_tail - grp_head) && pos < reach &&
                     reach <= SeqW'(grp_tail - grp_head)) begin
          entry_acked_q[e] <= entry_acked_q[e] | grp_rsp_status;
        end
      end
    end
  end

  a_group_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      SeqW'(grp_tail - grp_head) <= SeqW'(WindowDepth))
  else $error("group window above its depth");

  a_group_retire_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_retire && !grp_flushing |->
      (entry_mask_q[grp_head] & ~entry_acked_q[grp_head]) == '0)
  else $error("group entry %0d retired before every member acknowledged it", grp_head);

  a_group_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      jlb_snet_host.win_cpl_valid[G] |-> grp_retire)
  else $error("group completion without the oldest entry retiring");

  a_gsync_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_alloc_sync |-> jlb_snet_host.g_win[G].u_win.empty_q)
  else $error("GSYNC sent into a group window that is not empty");

  a_group_synced :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_alloc_sent && win_alloc_op != OP_SYNC |-> (grp_alloc_mask & ~synced_q) == '0)
  else $error("group request to %b sent without GSYNC (synchronized %b)", grp_alloc_mask, synced_q);

  a_group_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_alloc_sent |-> grp_alloc_mask != '0 && win_alloc_op != OP_READ)
  else $error("group request with an empty mask or a READ was sent");

  for (genvar d = 0; d < NumDomains; d++) begin : g_group_idle
    a_idle_group_entry :
    assert property (@(posedge clk) disable iff (!rst_n) grp_members[d] |=> !host_sched_idle[d])
    else $error("idle of domain %0d high while a group entry holds it", d);
  end

  a_group_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !jlb_snet_host.g_win[G].u_win.empty_q |=> !host_sched_group_idle)
  else $error("group idle high with group entries outstanding");

  // Cover points of the group stream
  logic grp_sent_gwrite;
  logic grp_sent_gsync;
  logic grp_stale;

  assign grp_sent_gwrite = host_ring_flit.valid && host_ring_flit.sop && ring_header.op == OP_GWRITE;
  assign grp_sent_gsync = host_ring_flit.valid && host_ring_flit.sop && ring_header.op == OP_GSYNC;
  assign grp_stale = jlb_snet_host.g_win[G].u_win.rx_win_rsp_p &&
      !jlb_snet_host.g_win[G].u_win.rsp_counted &&
      (grp_rsp.op inside {OP_STATUS, OP_NACK}) &&
      ((grp_members & (NumDomains'(1) << grp_rsp.src)) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mask_q         <= '0;
      gsync_after_reset_q <= 1'b1;
      gsync_after_fail_q  <= 1'b0;
    end else begin
      if (grp_alloc_sent) last_mask_q <= grp_alloc_mask;
      if (grp_alloc_sync) gsync_after_reset_q <= 1'b0;
      if (host_regs_group_link_error_p) gsync_after_fail_q <= 1'b1;
      else if (grp_alloc_sync) gsync_after_fail_q <= 1'b0;
    end
  end

  c_gwrite_sent :
  cover property (@(posedge clk) disable iff (!rst_n) grp_sent_gwrite);
  c_gsync_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) grp_alloc_sync && gsync_after_reset_q);
  c_gsync_after_failure :
  cover property (@(posedge clk) disable iff (!rst_n) grp_alloc_sync && gsync_after_fail_q);
  c_gsync_new_member :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_alloc_sync && !gsync_after_reset_q && !gsync_after_fail_q && synced_q != '0);
  c_gsync_power_return :
  cover property (@(posedge clk) disable iff (!rst_n) grp_alloc_sync && (grp_alloc_mask & ~$past(
      dom_pwr_on, 50
  )) != '0);
  c_retire_1 :
  cover property (@(posedge clk) disable iff (!rst_n) grp_retire && !grp_flushing && $countones(
      entry_mask_q[grp_head]
  ) == 1);
  c_retire_2 :
  cover property (@(posedge clk) disable iff (!rst_n) grp_retire && !grp_flushing && $countones(
      entry_mask_q[grp_head]
  ) == 2);
  c_retire_3 :
  cover property (@(posedge clk) disable iff (!rst_n) grp_retire && !grp_flushing && $countones(
      entry_mask_q[grp_head]
  ) == 3);
  c_retire_4 :
  cover property (@(posedge clk) disable iff (!rst_n) grp_retire && !grp_flushing && $countones(
      entry_mask_q[grp_head]
  ) == 4);
  c_mask_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_alloc_sent && last_mask_q != '0 && grp_alloc_mask != last_mask_q);
  c_group_nack_resend :
  cover property (@(posedge clk) disable iff (!rst_n)
      jlb_snet_host.g_win[G].u_win.rsp_nack && jlb_snet_host.g_win[G].u_win.rewind);
  c_group_timeout_resend :
  cover property (@(posedge clk) disable iff (!rst_n) jlb_snet_host.g_win[G].u_win.timeout_hit);
  c_group_failure :
  cover property (@(posedge clk) disable iff (!rst_n) host_regs_group_link_error_p);
  c_group_power_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_retire && !jlb_snet_host.g_win[G].u_win.dom_pwr_on);
  c_group_returned :
  cover property (@(posedge clk) disable iff (!rst_n) rx_trailer && is_group_op(rx_header.op));
  c_group_stale_ack :
  cover property (@(posedge clk) disable iff (!rst_n) grp_stale);

  // ==========================================================================
  // Quiet time before SYNC and GSYNC
  // ==========================================================================

  localparam int unsigned SinceW = TimeoutW + 1;

  logic     [NumDest-1:0]             since_event;
  logic     [NumDest-1:0][SinceW-1:0] since_q;
  logic     [NumDest-1:0]             sync_out;
  pkt_hdr_t                           out_header;

  assign out_header = pkt_hdr_t'(host_ring_flit.data);
  logic [NumDomains-1:0] since_pwr_on_q;
  logic [NumDomains-1:0] since_pwr_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pwr_on_q   <= '0;
      since_pwr_seen_q <= '0;
    end else begin
      since_pwr_on_q   <= dom_pwr_on;
      since_pwr_seen_q <= since_pwr_seen_q | dom_pwr_on;
    end
  end

  // Power still low from reset is no loss
  assign since_event = {
    ((since_pwr_on_q & ~dom_pwr_on) != '0) || host_regs_group_link_error_p,
    ~dom_pwr_on & since_pwr_seen_q
  };

  // Cycles since the last power loss or group failure, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '1;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (since_event[d]) begin
          since_q[d] <= '0;
        end else if (since_q[d] != '1) begin
          since_q[d] <= since_q[d] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      sync_out[d] = host_ring_flit.valid && host_ring_flit.sop && (out_header.op == OP_SYNC) &&
          (out_header.dst == NodeW'(d));
    end
    sync_out[G] = host_ring_flit.valid && host_ring_flit.sop && (out_header.op == OP_GSYNC);
  end

  for (genvar d = 0; d < NumDest; d++) begin : g_quiet
    a_sync_after_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        sync_out[d] |-> since_q[d] >= SinceW'(cfg_response_timeout))
    else
      $error(
          "SYNC or GSYNC %0d sent %0d cycles after a power loss or group failure", d, since_q[d]
      );

    c_sync_held_by_quiet :
    cover property (@(posedge clk) disable iff (!rst_n)
        !jlb_snet_host.quiet_tx_sync_ok[d] && jlb_snet_host.win_tx_sync_need[d] &&
        jlb_snet_host.win_tx_empty[d] && !jlb_snet_host.win_tx_discard[d] &&
        (chan_host_req_valid != '0));

    c_sync_at_quiet_end :
    cover property (@(posedge clk) disable iff (!rst_n)
        sync_out[d] && (since_q[d] <= SinceW'(cfg_response_timeout) + SinceW'(8)));
  end

endmodule

bind jlb_snet_host jlb_snet_host_chk u_jlb_snet_host_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chan_host_req_valid(chan_host_req_valid),
    .chan_host_req_last(chan_host_req_last),
    .chan_host_req_data(chan_host_req_data),
    .host_chan_req_ready(host_chan_req_ready),
    .host_chan_cpl_valid(host_chan_cpl_valid),
    .host_chan_cpl(host_chan_cpl),
    .host_ring_flit(host_ring_flit),
    .dom_pwr_on(dom_pwr_on),
    .host_regs_link_error_p(host_regs_link_error_p),
    .host_regs_undeliverable_p(host_regs_undeliverable_p),
    .host_regs_group_link_error_p(host_regs_group_link_error_p),
    .host_sched_idle(host_sched_idle),
    .host_sched_group_idle(host_sched_group_idle),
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
      win_tx_resend[4].op,
      win_tx_resend[3].op,
      win_tx_resend[2].op,
      win_tx_resend[1].op,
      win_tx_resend[0].op
    }),
    .win_resend_seq({
      win_tx_resend[4].seq,
      win_tx_resend[3].seq,
      win_tx_resend[2].seq,
      win_tx_resend[1].seq,
      win_tx_resend[0].seq
    }),
    .win_resend_len({
      win_tx_resend[4].len,
      win_tx_resend[3].len,
      win_tx_resend[2].len,
      win_tx_resend[1].len,
      win_tx_resend[0].len
    }),
    .cfg_response_timeout(response_timeout_q)
);
