// ============================================================================
// jlb_snet_host_tx.sv
// Channel arbiter and request packet builder
// ============================================================================

module jlb_snet_host_tx
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            cfg_inject_arm,
    input  pkt_op_e                                         cfg_inject_op,
    input  logic        [      NodeW-1:0]                   cfg_inject_dst,
    output logic                                            host_regs_inject_done_p,
    // request channels
    input  logic        [NumChannels-1:0]                   chan_host_req_valid,
    input  logic        [NumChannels-1:0][            31:0] chan_host_req_data,
    output logic        [NumChannels-1:0]                   host_chan_req_ready,
    // window state, group window last
    input  logic        [    NumDest-1:0]                   win_tx_room,
    input  logic        [    NumDest-1:0][ReplayCountW-1:0] win_tx_free_words,
    input  logic        [    NumDest-1:0]                   win_tx_barrier,
    input  logic        [    NumDest-1:0]                   win_tx_sync_need,
    input  logic        [    NumDest-1:0]                   win_tx_discard,
    input  logic        [    NumDest-1:0]                   win_tx_empty,
    input  logic        [    NumDest-1:0]                   win_tx_resend_ready,
    input  logic        [    NumDest-1:0][        SeqW-1:0] win_tx_tail_seq,
    input  win_resend_t [    NumDest-1:0]                   win_tx_resend,
    input  logic        [    NumDest-1:0][       RingW-1:0] win_tx_replay_rd_data,
    input  logic                                            grp_tx_reject,
    input  logic        [    NumDest-1:0]                   quiet_tx_sync_ok,
    input  logic                                            pwr_tx_fall,
    // window commands
    output logic        [    NumDest-1:0]                   tx_win_alloc_p,
    output win_alloc_t                                      tx_win_alloc,
    output logic        [    NumDest-1:0]                   tx_win_take_p,
    output logic        [    NumDest-1:0]                   tx_win_replay_wr_p,
    output logic        [      RingW-1:0]                   tx_win_replay_wr_data,
    output logic        [ ReplayPtrW-1:0]                   tx_win_replay_rd_ptr,
    // external channel
    input  logic                                            ext_cpl_done_p,
    output logic                                            tx_ext_reject_p,
    output pkt_op_e                                         tx_ext_reject_op,
    output logic        [    NumDest-1:0]                   tx_busy_dom,
    output logic        [    NumDest-1:0]                   tx_offer_dom,
    output logic        [ NumDomains-1:0]                   tx_busy_members,
    // ring
    output ring_flit_t                                      host_ring_flit
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_HEADER,
    TX_PAYLOAD,
    TX_TRAILER
  } tx_state_e;

  typedef enum logic [1:0] {
    KIND_NEW,
    KIND_RESEND,
    KIND_SYNC,
    KIND_REJECT
  } tx_kind_e;

  localparam int unsigned DomW = DestW;
  localparam int unsigned GapRun = 16;
  localparam int unsigned RunW = 5;

  // ==========================================================================
  // Builder state
  // ==========================================================================

  tx_state_e                                     state_q;
  tx_state_e                                     state_d;
  tx_kind_e                                      kind_q;
  logic      [       DomW-1:0]                   dom_q;
  logic      [    NumDest-1:0]                   dom_sel_q;
  logic      [ NumDomains-1:0]                   mask_q;
  logic      [      ChanW-1:0]                   chan_q;
  logic      [NumChannels-1:0]                   chan_sel_q;
  logic      [       LenW-1:0]                   left_q;
  logic      [       LenW-1:0]                   left_d;
  logic      [ ReplayPtrW-1:0]                   rd_ptr_q;
  logic      [ ReplayPtrW-1:0]                   rd_ptr_d;
  logic      [       CrcW-1:0]                   crc_q;
  logic                                          silent_q;
  logic                                          silent_d;
  logic                                          inject_q;
  logic                                          inject_d;
  pkt_op_e                                       op_d;
  logic                                          ext_busy_q;
  logic                                          inject_spent_q;
  logic      [      ChanW-1:0]                   chan_rr_q;
  logic      [       DomW-1:0]                   dom_rr_q;

  // ==========================================================================
  // Channel decode
  // ==========================================================================

  chan_cmd_t [NumChannels-1:0]                   chan_cmd;
  logic      [NumChannels-1:0][        DomW-1:0] chan_dom;
  logic      [NumChannels-1:0]                   chan_dst_ok;
  logic      [NumChannels-1:0][ReplayCountW-1:0] chan_need;
  logic      [NumChannels-1:0]                   chan_eligible;
  tx_kind_e  [NumChannels-1:0]                   chan_kind;

  // Domain channels always address their own domain
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_cmd[c] = chan_cmd_t'(chan_host_req_data[c]);
      if (c == ExtChannel) begin
        chan_dom[c]    = DomW'(chan_cmd[c].dst[DomIdxW-1:0]);
        chan_dst_ok[c] = (chan_cmd[c].dst < NodeW'(NumDomains));
      end else if (c == GroupChannel) begin
        chan_dom[c]    = DomW'(GroupDest);
        chan_dst_ok[c] = 1'b1;
      end else begin
        chan_dom[c]    = DomW'(c);
        chan_dst_ok[c] = 1'b1;
      end
      chan_need[c] = (chan_cmd[c].op == OP_WRITE) ? ReplayCountW'(chan_cmd[c].len) : '0;
    end
  end

  // The window state of each channel's destination, decoded without indexing
  // past the group window
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic open;
      logic room;
      logic discard;
      logic sync_need;
      logic empty;
      logic blocked;
      logic quiet;
      open = chan_host_req_valid[c] && !(c == ExtChannel && ext_busy_q);
      room = 1'b0;
      discard = 1'b0;
      sync_need = 1'b0;
      empty = 1'b0;
      blocked = 1'b0;
      quiet = 1'b0;
      for (int d = 0; d < NumDest; d++) begin
        if (chan_dom[c] == DomW'(d)) begin
          room      = win_tx_room[d] && (win_tx_free_words[d] >= chan_need[c]);
          discard   = win_tx_discard[d];
          sync_need = win_tx_sync_need[d];
          empty     = win_tx_empty[d];
          blocked   = win_tx_barrier[d] || win_tx_resend_ready[d];
          quiet     = quiet_tx_sync_ok[d];
        end
      end
      chan_kind[c] = KIND_NEW;
      chan_eligible[c] = 1'b0;
      if (!chan_dst_ok[c]) begin
        chan_kind[c]     = KIND_REJECT;
        chan_eligible[c] = open;
      end else if (discard) begin
        chan_eligible[c] = open && room;
      end else if (c == GroupChannel && grp_tx_reject) begin
        // Failed alone in an empty window, so good entries keep their order
        chan_eligible[c] = open && empty;
      end else if (sync_need) begin
        chan_kind[c]     = KIND_SYNC;
        chan_eligible[c] = open && empty && quiet;
      end else begin
        chan_eligible[c] = open && room && !blocked;
      end
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  logic             select_en;
  logic             select_resend;
  logic [ DomW-1:0] select_resend_dom;
  logic             select_chan;
  logic [ChanW-1:0] select_chan_idx;

  // A node drains its insertion FIFO only on idle input cycles, so after a
  // run of GapRun words the host leaves one cycle idle at a packet boundary.
  // Without it a node behind a saturated link could never insert.
  logic [ RunW-1:0] run_q;
  logic             gap_due;

  assign gap_due   = (run_q >= RunW'(GapRun - 1));
  assign select_en = (state_q == TX_IDLE) || (state_q == TX_TRAILER && !gap_due);

  // Resends go first, round-robin over destinations and the group
  always_comb begin
    select_resend = 1'b0;
    select_resend_dom = '0;
    for (int k = NumDest - 1; k >= 0; k--) begin
      logic [DomW:0] idx;
      idx = {1'b0, dom_rr_q} + (DomW + 1)'(k);
      if (idx >= (DomW + 1)'(NumDest)) begin
        idx = idx - (DomW + 1)'(NumDest);
      end
      for (int d = 0; d < NumDest; d++) begin
        if (idx == (DomW + 1)'(d) && win_tx_resend_ready[d]) begin
          select_resend = 1'b1;
          select_resend_dom = DomW'(d);
        end
      end
    end
  end

  // Round-robin over channels starting after the last one served
  always_comb begin
    select_chan = 1'b0;
    select_chan_idx = '0;
    for (int k = NumChannels - 1; k >= 0; k--) begin
      logic [ChanW:0] idx;
      idx = {1'b0, chan_rr_q} + (ChanW + 1)'(k);
      if (idx >= (ChanW + 1)'(NumChannels)) begin
        idx = idx - (ChanW + 1)'(NumChannels);
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (idx == (ChanW + 1)'(c) && chan_eligible[c]) begin
          select_chan = 1'b1;
          select_chan_idx = ChanW'(c);
        end
      end
    end
  end

  // Selected channel, decoded without indexing past the last channel
  tx_kind_e            select_kind;
  logic     [DomW-1:0] select_dom;

  always_comb begin
    select_kind = KIND_NEW;
    select_dom  = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (select_chan_idx == ChanW'(c)) begin
        select_kind = chan_kind[c];
        select_dom  = chan_dom[c];
      end
    end
  end

  logic select_fire;
  assign select_fire = select_en && (select_resend || select_chan);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q     <= KIND_NEW;
      dom_q      <= '0;
      dom_sel_q  <= NumDest'(1);
      chan_q     <= '0;
      chan_sel_q <= '0;
    end else if (select_fire) begin
      if (select_resend) begin
        kind_q     <= KIND_RESEND;
        dom_q      <= select_resend_dom;
        dom_sel_q  <= NumDest'(1) << select_resend_dom;
        chan_q     <= '0;
        chan_sel_q <= '0;
      end else begin
        kind_q     <= select_kind;
        dom_q      <= select_dom;
        dom_sel_q  <= NumDest'(1) << select_dom;
        chan_q     <= select_chan_idx;
        chan_sel_q <= NumChannels'(1) << select_chan_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_rr_q <= '0;
    end else if (select_fire && select_resend) begin
      dom_rr_q <= (select_resend_dom == DomW'(NumDest - 1)) ? '0 : select_resend_dom + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_rr_q <= '0;
    end else if (select_fire && !select_resend) begin
      chan_rr_q <= (select_chan_idx == ChanW'(NumChannels - 1)) ? '0 : select_chan_idx + 1'b1;
    end
  end

  // ==========================================================================
  // Packet words
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  chan_cmd_t               cmd;  // dst was decoded per channel above
  // verilator lint_on UNUSEDSIGNAL
  win_resend_t             resend;
  logic                    chan_beat;
  pkt_hdr_t                header;
  logic        [     31:0] word_d;
  logic                    word_valid;
  logic                    word_sop;
  logic                    word_eop;
  logic                    header_go;
  logic                    header_silent;
  logic                    beat_take;
  logic        [ CrcW-1:0] crc_word;
  logic        [ CrcW-1:0] crc_seed;
  logic        [ CrcW-1:0] crc_trailer;
  pkt_trl_t                trailer;

  logic        [RingW-1:0] chan_word;

  always_comb begin
    chan_word = '0;
    chan_beat = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_sel_q[c]) begin
        chan_word = chan_word | chan_host_req_data[c];
        chan_beat = chan_beat | chan_host_req_valid[c];
      end
    end
  end

  assign cmd = chan_cmd_t'(chan_word);

  // Selected destination, AND-OR over the one-hot select
  logic                  sel_group;
  logic                  sel_discard;
  logic [      SeqW-1:0] sel_tail_seq;
  logic [     RingW-1:0] sel_replay_word;
  logic [NumDomains-1:0] sel_mask;

  assign sel_group = dom_sel_q[GroupDest];

  always_comb begin
    resend          = '0;
    sel_discard     = 1'b0;
    sel_tail_seq    = '0;
    sel_replay_word = '0;
    for (int d = 0; d < NumDest; d++) begin
      if (dom_sel_q[d]) begin
        resend          = resend | win_tx_resend[d];
        sel_discard     = sel_discard | win_tx_discard[d];
        sel_tail_seq    = sel_tail_seq | win_tx_tail_seq[d];
        sel_replay_word = sel_replay_word | win_tx_replay_rd_data[d];
      end
    end
  end

  // Group packets go to the member mask of the command or of the entry
  always_comb begin
    header        = '0;
    header.src    = HostNode;
    header.dst    = NodeW'(dom_q);
    header_silent = 1'b0;
    op_d          = cmd.op;
    unique case (kind_q)
      KIND_NEW: begin
        header.op     = cmd.op;
        header.seq    = sel_tail_seq;
        header.len    = cmd.len;
        header.addr   = cmd.addr;
        header_silent = sel_discard || (sel_group && grp_tx_reject);
      end
      KIND_RESEND: begin
        header.op   = resend.op;
        header.seq  = resend.seq;
        header.len  = resend.len;
        header.addr = resend.addr;
        op_d        = resend.op;
      end
      KIND_SYNC: begin
        header.op  = OP_SYNC;
        header.seq = sel_tail_seq;
        op_d       = OP_SYNC;
      end
      default: begin
        header_silent = 1'b1;
      end
    endcase
    sel_mask = (kind_q == KIND_RESEND) ? resend.mask : cmd.dst[NumDomains-1:0];
    if (sel_group) begin
      header.dst = NodeW'(sel_mask);
      header.op  = (op_d == OP_SYNC) ? OP_GSYNC : OP_GWRITE;
    end
  end

  // Trailer code is always OK on requests
  jlb_crc16 #(
      .Bits(RingW)
  ) u_crc_word (
      .crc_in (crc_seed),
      .data_in(word_d),
      .crc_out(crc_word)
  );

  jlb_crc16 #(
      .Bits(RingW / 2)
  ) u_crc_trailer (
      .crc_in (crc_q),
      .data_in({RESP_OK, 16'h0000}),
      .crc_out(crc_trailer)
  );

  assign crc_seed = (state_q == TX_HEADER) ? CrcInit : crc_q;

  always_comb begin
    trailer.code = RESP_OK;
    trailer.crc  = crc_trailer ^ {{(CrcW - 1) {1'b0}}, inject_q};
  end

  // ==========================================================================
  // Builder sequence
  // ==========================================================================

  always_comb begin
    state_d    = state_q;
    left_d     = left_q;
    rd_ptr_d   = rd_ptr_q;
    silent_d   = silent_q;
    inject_d   = inject_q;
    word_d     = '0;
    word_valid = 1'b0;
    word_sop   = 1'b0;
    word_eop   = 1'b0;
    beat_take  = 1'b0;

    unique case (state_q)
      TX_HEADER: begin
        // The header word feeds the CRC whether or not it is still wanted,
        // which keeps the late header_go decision off the CRC path
        word_d = header;
        if (!header_go) begin
          state_d = TX_IDLE;
        end else begin
          word_valid = !header_silent;
          word_sop = 1'b1;
          silent_d = header_silent;
          beat_take = (kind_q == KIND_NEW) || (kind_q == KIND_REJECT);
          rd_ptr_d = resend.ptr;
          left_d = (op_d == OP_WRITE) ? ((kind_q == KIND_RESEND) ? resend.len : cmd.len) : '0;
          inject_d   = !header_silent && cfg_inject_arm && !inject_spent_q &&
              (header.op == cfg_inject_op) && (header.dst == cfg_inject_dst);
          state_d = (left_d == '0) ? TX_TRAILER : TX_PAYLOAD;
        end
      end
      TX_PAYLOAD: begin
        if (kind_q == KIND_RESEND) begin
          word_d     = sel_replay_word;
          word_valid = !silent_q;
          rd_ptr_d   = rd_ptr_q + 1'b1;
          left_d     = left_q - 1'b1;
        end else if (chan_beat) begin
          word_d     = chan_word;
          word_valid = !silent_q;
          beat_take  = 1'b1;
          left_d     = left_q - 1'b1;
        end
        if (left_d == '0) begin
          state_d = TX_TRAILER;
        end
      end
      TX_TRAILER: begin
        word_d     = trailer;
        word_valid = !silent_q;
        word_eop   = 1'b1;
        inject_d   = 1'b0;
        state_d    = TX_IDLE;
      end
      default: begin
        state_d = TX_IDLE;
      end
    endcase

    if (select_fire) begin
      state_d = TX_HEADER;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= TX_IDLE;
      left_q   <= '0;
      rd_ptr_q <= '0;
      silent_q <= 1'b0;
      inject_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      left_q   <= left_d;
      rd_ptr_q <= rd_ptr_d;
      silent_q <= silent_d;
      inject_q <= inject_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (state_q == TX_HEADER || (state_q == TX_PAYLOAD && (kind_q == KIND_RESEND || chan_beat))) begin
      crc_q <= crc_word;
    end
  end

  // ==========================================================================
  // Ring output
  // ==========================================================================

  ring_flit_t ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else begin
      ring_q <= '{
          valid: word_valid,
          sop: word_sop && word_valid,
          eop: word_eop && word_valid,
          data: word_valid ? word_d : '0
      };
    end
  end

  assign host_ring_flit = ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!word_valid) begin
      run_q <= '0;
    end else if (!gap_due) begin
      run_q <= run_q + 1'b1;
    end
  end

  // ==========================================================================
  // Channel and window commands
  // ==========================================================================

  logic header_fire;
  assign header_fire = (state_q == TX_HEADER) && header_go;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      host_chan_req_ready[c] = beat_take && chan_sel_q[c];
    end
  end

  // Whether the header is still wanted, decoded per destination from that
  // window's own state, so that one window's power input has no timing path
  // into the strobes of another window. A flush that ended since selection
  // leaves a SYNC to send ahead of a new request.
  logic [NumDest-1:0] header_go_dom;
  logic [NumDest-1:0] reject_dom;
  logic [NumDest-1:0] sync_go_dom;

  assign reject_dom  = {grp_tx_reject, {NumDomains{1'b0}}};

  // A power loss in the header cycle itself is not yet in the quiet flags.
  // A domain's own loss already shows as a discard, and a fall of any
  // domain holds back a GSYNC here.
  assign sync_go_dom = quiet_tx_sync_ok & {!pwr_tx_fall, {NumDomains{1'b1}}};

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      unique case (kind_q)
        KIND_NEW:
        header_go_dom[d] = win_tx_discard[d] ||
            (reject_dom[d] ? win_tx_empty[d] : !win_tx_sync_need[d]);
        KIND_RESEND: header_go_dom[d] = win_tx_resend_ready[d];
        KIND_SYNC:
        header_go_dom[d] = win_tx_sync_need[d] && win_tx_empty[d] && !win_tx_discard[d] &&
            !reject_dom[d] && sync_go_dom[d];
        default: header_go_dom[d] = 1'b1;
      endcase
    end
  end

  // One-hot select keeps the strobe an AND-OR of the per-window terms
  assign header_go = |(header_go_dom & dom_sel_q);

  always_comb begin
    tx_win_alloc_p = '0;
    tx_win_take_p = '0;
    tx_win_replay_wr_p = '0;
    tx_win_alloc.op = op_d;
    tx_win_alloc.len = (kind_q == KIND_SYNC) ? '0 : cmd.len;
    tx_win_alloc.addr = (kind_q == KIND_SYNC) ? '0 : cmd.addr;
    tx_win_alloc.chan = chan_q;
    tx_win_alloc.mask = cmd.dst[NumDomains-1:0];
    tx_win_alloc.discard = header_silent;
    for (int d = 0; d < NumDest; d++) begin
      if ((state_q == TX_HEADER) && dom_sel_q[d] && header_go_dom[d]) begin
        tx_win_alloc_p[d] = (kind_q == KIND_NEW) || (kind_q == KIND_SYNC);
        tx_win_take_p[d]  = (kind_q == KIND_RESEND);
      end
    end
    if (state_q == TX_PAYLOAD && kind_q == KIND_NEW && chan_beat) begin
      tx_win_replay_wr_p = dom_sel_q;
    end
  end

  assign tx_win_replay_wr_data = chan_word;
  assign tx_win_replay_rd_ptr  = rd_ptr_q;

  // ==========================================================================
  // External channel and busy flags
  // ==========================================================================

  // One external request at a time keeps its completions in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_busy_q <= 1'b0;
    end else if (header_fire && chan_q == ChanW'(ExtChannel) &&
                 (kind_q == KIND_NEW || kind_q == KIND_REJECT)) begin
      ext_busy_q <= 1'b1;
    end else if (ext_cpl_done_p) begin
      ext_busy_q <= 1'b0;
    end
  end

  pkt_op_e reject_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_op_q <= OP_WRITE;
    end else if (header_fire && kind_q == KIND_REJECT) begin
      reject_op_q <= cmd.op;
    end
  end

  assign tx_ext_reject_p  = (state_q == TX_TRAILER) && (kind_q == KIND_REJECT);
  assign tx_ext_reject_op = reject_op_q;

  always_comb begin
    tx_busy_dom = '0;
    if (state_q != TX_IDLE && kind_q != KIND_REJECT) begin
      tx_busy_dom = dom_sel_q;
    end
  end

  // A channel shows a command beat except while its payload is being taken
  logic [NumChannels-1:0] chan_offer;

  always_comb begin
    tx_offer_dom = '0;
    for (int c = 0; c < NumChannels; c++) begin
      chan_offer[c] = chan_host_req_valid[c] && chan_dst_ok[c] &&
          !((state_q == TX_PAYLOAD) && (kind_q != KIND_RESEND) && chan_sel_q[c]);
      if (chan_offer[c]) begin
        tx_offer_dom[chan_dom[c]] = 1'b1;
      end
    end
  end

  // Members of the group command offered and of the group packet being built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (header_fire) begin
      mask_q <= sel_group ? header.dst[NumDomains-1:0] : '0;
    end
  end

  always_comb begin
    tx_busy_members = '0;
    if (chan_offer[GroupChannel]) begin
      tx_busy_members = chan_cmd[GroupChannel].dst[NumDomains-1:0];
    end
    if (state_q == TX_PAYLOAD || state_q == TX_TRAILER) begin
      tx_busy_members = tx_busy_members | mask_q;
    end
  end

  // ==========================================================================
  // Safety-test CRC corruption
  // ==========================================================================

  // The arm bit is cleared by the registers a cycle after the done pulse, so
  // it is ignored until it has been seen low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_spent_q <= 1'b0;
    end else if (!cfg_inject_arm || (state_q == TX_TRAILER && inject_q)) begin
      inject_spent_q <= cfg_inject_arm;
    end
  end

  assign host_regs_inject_done_p = (state_q == TX_TRAILER) && inject_q;

endmodule
