// ============================================================================
// jlb_snet_host.sv
// Ring host: channels, replay windows and response routing
// ============================================================================

module jlb_snet_host
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  host_cfg_t                            regs_host_cfg,
    output logic                                 host_regs_inject_done_p,
    output logic                                 host_regs_undeliverable_p,
    output logic         [ NumDomains-1:0]       host_regs_link_error_p,
    output logic         [ NumDomains-1:0]       host_regs_power_fail_p,
    output logic                                 host_regs_group_link_error_p,
    input  logic         [ NumDomains-1:0]       dom_pwr_on,
    input  logic         [NumChannels-1:0]       chan_host_req_valid,
    input  logic         [NumChannels-1:0]       chan_host_req_last,
    input  logic         [NumChannels-1:0][31:0] chan_host_req_data,
    output logic         [NumChannels-1:0]       host_chan_req_ready,
    output logic         [NumChannels-1:0]       host_chan_cpl_valid,
    output chan_cpl_t    [NumChannels-1:0]       host_chan_cpl,
    output logic         [ NumDomains-1:0]       host_sched_status_valid,
    output status_word_t [ NumDomains-1:0]       host_sched_status,
    output logic         [ NumDomains-1:0]       host_sched_idle,
    output logic                                 host_sched_group_idle,
    output ring_flit_t                           host_ring_flit,
    input  ring_flit_t                           ring_host_flit
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  logic        [   NumDest-1:0]                   win_tx_room;
  logic        [   NumDest-1:0][ReplayCountW-1:0] win_tx_free_words;
  logic        [   NumDest-1:0]                   win_tx_barrier;
  logic        [   NumDest-1:0]                   win_sync_need;
  logic        [   NumDest-1:0]                   win_tx_sync_need;
  logic        [   NumDest-1:0]                   win_tx_discard;
  logic        [   NumDest-1:0]                   win_tx_empty;
  logic        [   NumDest-1:0]                   win_tx_resend_ready;
  logic        [   NumDest-1:0][        SeqW-1:0] win_tx_tail_seq;
  win_resend_t [   NumDest-1:0]                   win_tx_resend;
  logic        [   NumDest-1:0][       RingW-1:0] win_tx_replay_rd_data;
  logic        [   NumDest-1:0][  NumDomains-1:0] win_members;
  logic        [   NumDest-1:0]                   tx_win_alloc_p;
  win_alloc_t                                     tx_win_alloc;
  logic        [   NumDest-1:0]                   tx_win_take_p;
  logic        [   NumDest-1:0]                   tx_win_replay_wr_p;
  logic        [     RingW-1:0]                   tx_win_replay_wr_data;
  logic        [ReplayPtrW-1:0]                   tx_win_replay_rd_ptr;
  logic        [   NumDest-1:0]                   rx_win_rsp_p;
  logic        [NumDomains-1:0]                   rx_dom_rsp_p;
  host_rsp_t                                      rx_win_rsp;
  logic        [   NumDest-1:0]                   win_cpl_valid;
  logic        [   NumDest-1:0][       ChanW-1:0] win_cpl_chan;
  chan_cpl_t   [   NumDest-1:0]                   win_cpl;
  logic        [   NumDest-1:0]                   win_link_error_p;
  // The group window gives no power failure pulse
  // verilator lint_off UNUSEDSIGNAL
  logic        [   NumDest-1:0]                   win_power_fail_p;
  // verilator lint_on UNUSEDSIGNAL
  logic        [   NumDest-1:0]                   win_pwr_on;
  logic                                           tx_ext_reject_p;
  pkt_op_e                                        tx_ext_reject_op;
  logic        [   NumDest-1:0]                   tx_busy_dom;
  logic        [   NumDest-1:0]                   tx_offer_dom;
  logic        [NumDomains-1:0]                   tx_busy_members;
  logic                                           ext_cpl_done_p;
  logic                                           grp_tx_reject;
  logic        [   NumDest-1:0]                   quiet_tx_sync_ok;
  logic                                           pwr_tx_fall;

  // Retry settings reach the five windows through a flop, so a change takes
  // effect one cycle later and the register block's wires stay off the
  // resend decision path.
  logic        [  AttemptW-1:0]                   attempt_limit_q;
  logic        [  TimeoutW-1:0]                   response_timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_limit_q    <= '0;
      response_timeout_q <= '0;
    end else begin
      attempt_limit_q    <= regs_host_cfg.attempt_limit;
      response_timeout_q <= regs_host_cfg.response_timeout;
    end
  end

  // The builder takes len from the command beat, so last is only checked
  // verilator lint_off UNUSEDSIGNAL
  logic [NumChannels-1:0] req_last_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign req_last_unused = chan_host_req_last;

  // ==========================================================================
  // Builder
  // ==========================================================================

  jlb_snet_host_tx u_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_inject_arm         (regs_host_cfg.inject_arm),
      .cfg_inject_op          (regs_host_cfg.inject_op),
      .cfg_inject_dst         (regs_host_cfg.inject_dst),
      .host_regs_inject_done_p(host_regs_inject_done_p),
      .chan_host_req_valid    (chan_host_req_valid),
      .chan_host_req_data     (chan_host_req_data),
      .host_chan_req_ready    (host_chan_req_ready),
      .win_tx_room            (win_tx_room),
      .win_tx_free_words      (win_tx_free_words),
      .win_tx_barrier         (win_tx_barrier),
      .win_tx_sync_need       (win_tx_sync_need),
      .win_tx_discard         (win_tx_discard),
      .win_tx_empty           (win_tx_empty),
      .win_tx_resend_ready    (win_tx_resend_ready),
      .win_tx_tail_seq        (win_tx_tail_seq),
      .win_tx_resend          (win_tx_resend),
      .win_tx_replay_rd_data  (win_tx_replay_rd_data),
      .grp_tx_reject          (grp_tx_reject),
      .quiet_tx_sync_ok       (quiet_tx_sync_ok),
      .pwr_tx_fall            (pwr_tx_fall),
      .tx_win_alloc_p         (tx_win_alloc_p),
      .tx_win_alloc           (tx_win_alloc),
      .tx_win_take_p          (tx_win_take_p),
      .tx_win_replay_wr_p     (tx_win_replay_wr_p),
      .tx_win_replay_wr_data  (tx_win_replay_wr_data),
      .tx_win_replay_rd_ptr   (tx_win_replay_rd_ptr),
      .ext_cpl_done_p         (ext_cpl_done_p),
      .tx_ext_reject_p        (tx_ext_reject_p),
      .tx_ext_reject_op       (tx_ext_reject_op),
      .tx_busy_dom            (tx_busy_dom),
      .tx_offer_dom           (tx_offer_dom),
      .tx_busy_members        (tx_busy_members),
      .host_ring_flit         (host_ring_flit)
  );

  // ==========================================================================
  // Windows
  // ==========================================================================

  // Window GroupDest holds the group stream. Its power input is low while a
  // member of any outstanding group entry is powered down.
  assign win_pwr_on   = {&(dom_pwr_on | ~win_members[GroupDest]), dom_pwr_on};
  assign rx_win_rsp_p = {|rx_dom_rsp_p, rx_dom_rsp_p};

  for (genvar d = 0; d < NumDest; d++) begin : g_win
    jlb_snet_host_window #(
        .Group(d == GroupDest)
    ) u_win (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cfg_attempt_limit    (attempt_limit_q),
        .cfg_response_timeout (response_timeout_q),
        .dom_pwr_on           (win_pwr_on[d]),
        .win_tx_room          (win_tx_room[d]),
        .win_tx_free_words    (win_tx_free_words[d]),
        .win_tx_barrier       (win_tx_barrier[d]),
        .win_tx_sync_need     (win_sync_need[d]),
        .win_tx_discard       (win_tx_discard[d]),
        .win_tx_empty         (win_tx_empty[d]),
        .win_tx_resend_ready  (win_tx_resend_ready[d]),
        .win_tx_tail_seq      (win_tx_tail_seq[d]),
        .win_tx_resend        (win_tx_resend[d]),
        .win_tx_members       (win_members[d]),
        .tx_win_alloc_p       (tx_win_alloc_p[d]),
        .tx_win_alloc         (tx_win_alloc),
        .tx_win_take_p        (tx_win_take_p[d]),
        .tx_win_replay_wr_p   (tx_win_replay_wr_p[d]),
        .tx_win_replay_wr_data(tx_win_replay_wr_data),
        .tx_win_replay_rd_ptr (tx_win_replay_rd_ptr),
        .win_tx_replay_rd_data(win_tx_replay_rd_data[d]),
        .rx_win_rsp_p         (rx_win_rsp_p[d]),
        .rx_win_rsp           (rx_win_rsp),
        .win_cpl_valid        (win_cpl_valid[d]),
        .win_cpl_chan         (win_cpl_chan[d]),
        .win_cpl              (win_cpl[d]),
        .win_link_error_p     (win_link_error_p[d]),
        .win_power_fail_p     (win_power_fail_p[d])
    );
  end

  // ==========================================================================
  // Group synchronization
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  chan_cmd_t                  group_cmd;  // op and mask decide here
  // verilator lint_on UNUSEDSIGNAL
  logic      [NumDomains-1:0] group_mask;
  logic      [NumDomains-1:0] sync_mask_q;
  logic                       group_alloc_sent;

  assign group_cmd = chan_cmd_t'(chan_host_req_data[GroupChannel]);
  assign group_mask = group_cmd.dst[NumDomains-1:0];

  // A READ, an empty mask or a powered-down member is failed without being
  // sent
  assign grp_tx_reject = (group_cmd.op != OP_WRITE) || (group_mask == '0) ||
      ((group_mask & ~dom_pwr_on) != '0);

  // A GSYNC goes first when the mask names a domain outside the mask of the
  // last GSYNC, as reduced since
  always_comb begin
    win_tx_sync_need = win_sync_need;
    win_tx_sync_need[GroupDest] = win_sync_need[GroupDest] || ((group_mask & ~sync_mask_q) != '0);
  end

  assign group_alloc_sent = tx_win_alloc_p[GroupDest] && !tx_win_alloc.discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_mask_q <= '0;
    end else if (win_link_error_p[GroupDest] || !win_pwr_on[GroupDest]) begin
      sync_mask_q <= '0;
    end else if (group_alloc_sent) begin
      sync_mask_q <= tx_win_alloc.mask & dom_pwr_on;
    end else begin
      sync_mask_q <= sync_mask_q & dom_pwr_on;
    end
  end

  // ==========================================================================
  // Quiet time before a SYNC
  // ==========================================================================

  // A packet sent before a power loss or a group failure can still be on the
  // ring and meet the reset endpoint. The first SYNC to a domain after its
  // power loss, and the first GSYNC after a group failure or any power loss,
  // therefore wait response_timeout cycles, so that no older packet or
  // response is left on the ring. The timers restart in every cycle of the
  // event and end in a registered flag that the arbiter takes as is.
  logic [NumDomains-1:0]               pwr_on_q;
  logic [NumDomains-1:0]               pwr_seen_q;
  logic [   NumDest-1:0]               quiet_event;
  logic [   NumDest-1:0][TimeoutW-1:0] quiet_timer_q;
  logic [   NumDest-1:0]               quiet_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_on_q   <= '0;
      pwr_seen_q <= '0;
    end else begin
      pwr_on_q   <= dom_pwr_on;
      pwr_seen_q <= pwr_seen_q | dom_pwr_on;
    end
  end

  // A domain's own timer runs from the end of its power loss. The group
  // timer runs from any fall, because a domain that stays down must not
  // hold back the groups that leave it out.
  assign pwr_tx_fall = (pwr_on_q & ~dom_pwr_on) != '0;
  // The ring and the endpoints leave reset together and empty, so the power
  // that is still low from reset is no loss and starts no quiet time.
  assign quiet_event = {pwr_tx_fall || win_link_error_p[GroupDest], ~dom_pwr_on & pwr_seen_q};

  for (genvar d = 0; d < NumDest; d++) begin : g_quiet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_timer_q[d] <= '0;
      end else if (quiet_event[d]) begin
        quiet_timer_q[d] <= '0;
      end else if (!quiet_done_q[d]) begin
        quiet_timer_q[d] <= quiet_timer_q[d] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_done_q[d] <= 1'b1;
      end else if (quiet_event[d] || !quiet_done_q[d]) begin
        quiet_done_q[d] <= !quiet_event[d] && (quiet_timer_q[d] >= response_timeout_q);
      end
    end
  end

  assign quiet_tx_sync_ok = quiet_done_q;

  // ==========================================================================
  // Response parser
  // ==========================================================================

  jlb_snet_host_rx u_rx (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ring_host_flit           (ring_host_flit),
      .rx_win_rsp_p             (rx_dom_rsp_p),
      .rx_win_rsp               (rx_win_rsp),
      .host_sched_status_valid  (host_sched_status_valid),
      .host_sched_status        (host_sched_status),
      .host_regs_undeliverable_p(host_regs_undeliverable_p)
  );

  // ==========================================================================
  // Completion routing
  // ==========================================================================

  logic      [NumChannels-1:0] cpl_valid_d;
  chan_cpl_t [NumChannels-1:0] cpl_d;
  logic      [NumChannels-1:0] cpl_valid_q;
  chan_cpl_t [NumChannels-1:0] cpl_q;

  // Window d serves channel d and the external channel, and the external
  // channel has one request outstanding, so no two completions collide.
  // The group window serves only the group channel. Data is selected by the
  // head entries alone, so that it does not wait for the retire decision.
  always_comb begin
    cpl_valid_d = '0;
    cpl_d = '0;
    for (int d = 0; d < NumDomains; d++) begin
      cpl_d[d] = win_cpl[d];
      if (win_cpl_valid[d] && win_cpl_chan[d] == ChanW'(d)) begin
        cpl_valid_d[d] = 1'b1;
      end
      if (win_cpl_valid[d] && win_cpl_chan[d] == ChanW'(ExtChannel)) begin
        cpl_valid_d[ExtChannel] = 1'b1;
      end
      if (!win_tx_empty[d] && win_cpl_chan[d] == ChanW'(ExtChannel) && win_cpl[d].op != OP_SYNC) begin
        cpl_d[ExtChannel] = cpl_d[ExtChannel] | win_cpl[d];
      end
    end
    cpl_valid_d[GroupChannel] = win_cpl_valid[GroupDest];
    cpl_d[GroupChannel] = win_cpl[GroupDest];
    if (tx_ext_reject_p) begin
      cpl_valid_d[ExtChannel] = 1'b1;
      cpl_d[ExtChannel] = '0;
      cpl_d[ExtChannel].op = tx_ext_reject_op;
      cpl_d[ExtChannel].link_error = 1'b1;
    end
  end

  assign ext_cpl_done_p = cpl_valid_d[ExtChannel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= '0;
    end else begin
      cpl_valid_q <= cpl_valid_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (cpl_valid_d[c]) begin
          cpl_q[c] <= cpl_d[c];
        end
      end
    end
  end

  // A failed request carries no code and no data
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      host_chan_cpl[c] = cpl_q[c];
      if (cpl_q[c].link_error) begin
        host_chan_cpl[c].code  = RESP_OK;
        host_chan_cpl[c].rdata = '0;
      end
    end
  end

  assign host_chan_cpl_valid = cpl_valid_q;

  // ==========================================================================
  // Status outputs
  // ==========================================================================

  logic [NumDomains-1:0] link_error_q;
  logic [NumDomains-1:0] power_fail_q;
  logic [NumDomains-1:0] idle_q;
  logic                  group_link_error_q;
  logic                  group_idle_q;
  logic [NumDomains-1:0] dom_quiet;
  logic                  group_quiet;

  // A domain is busy also while group work names it
  assign dom_quiet = win_tx_empty[NumDomains-1:0] & ~tx_busy_dom[NumDomains-1:0] &
      ~tx_offer_dom[NumDomains-1:0] & ~win_members[GroupDest] & ~tx_busy_members;
  assign group_quiet = win_tx_empty[GroupDest] && !tx_busy_dom[GroupDest] &&
      !tx_offer_dom[GroupDest];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_error_q       <= '0;
      power_fail_q       <= '0;
      idle_q             <= '1;
      group_link_error_q <= 1'b0;
      group_idle_q       <= 1'b1;
    end else begin
      link_error_q       <= win_link_error_p[NumDomains-1:0];
      power_fail_q       <= win_power_fail_p[NumDomains-1:0];
      idle_q             <= dom_quiet;
      group_link_error_q <= win_link_error_p[GroupDest];
      group_idle_q       <= group_quiet;
    end
  end

  assign host_regs_link_error_p       = link_error_q;
  assign host_regs_power_fail_p       = power_fail_q;
  assign host_regs_group_link_error_p = group_link_error_q;
  assign host_sched_idle              = idle_q;
  assign host_sched_group_idle        = group_idle_q;

endmodule
