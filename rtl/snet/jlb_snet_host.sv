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
    output ring_flit_t                           host_ring_flit,
    input  ring_flit_t                           ring_host_flit
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  logic        [ NumDomains-1:0]                   win_tx_room;
  logic        [ NumDomains-1:0][ReplayCountW-1:0] win_tx_free_words;
  logic        [ NumDomains-1:0]                   win_tx_barrier;
  logic        [ NumDomains-1:0]                   win_tx_sync_need;
  logic        [ NumDomains-1:0]                   win_tx_discard;
  logic        [ NumDomains-1:0]                   win_tx_empty;
  logic        [ NumDomains-1:0]                   win_tx_resend_ready;
  logic        [ NumDomains-1:0][        SeqW-1:0] win_tx_tail_seq;
  win_resend_t [ NumDomains-1:0]                   win_tx_resend;
  logic        [ NumDomains-1:0][       RingW-1:0] win_tx_replay_rd_data;
  logic        [ NumDomains-1:0]                   tx_win_alloc_p;
  win_alloc_t                                      tx_win_alloc;
  logic        [ NumDomains-1:0]                   tx_win_take_p;
  logic        [ NumDomains-1:0]                   tx_win_replay_wr_p;
  logic        [      RingW-1:0]                   tx_win_replay_wr_data;
  logic        [ ReplayPtrW-1:0]                   tx_win_replay_rd_ptr;
  logic        [ NumDomains-1:0]                   rx_win_rsp_p;
  host_rsp_t                                       rx_win_rsp;
  logic        [ NumDomains-1:0]                   win_cpl_valid;
  logic        [ NumDomains-1:0][       ChanW-1:0] win_cpl_chan;
  chan_cpl_t   [ NumDomains-1:0]                   win_cpl;
  logic        [ NumDomains-1:0]                   win_link_error_p;
  logic        [ NumDomains-1:0]                   win_power_fail_p;
  logic                                            tx_ext_reject_p;
  pkt_op_e                                         tx_ext_reject_op;
  logic        [ NumDomains-1:0]                   tx_busy_dom;
  logic        [ NumDomains-1:0]                   tx_offer_dom;
  logic                                            ext_cpl_done_p;

  // The builder takes len from the command beat, so last is only checked
  // verilator lint_off UNUSEDSIGNAL
  logic        [NumChannels-1:0]                   req_last_unused;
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
      .host_ring_flit         (host_ring_flit)
  );

  // ==========================================================================
  // Windows
  // ==========================================================================

  for (genvar d = 0; d < NumDomains; d++) begin : g_win
    jlb_snet_host_window u_win (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cfg_attempt_limit    (regs_host_cfg.attempt_limit),
        .cfg_response_timeout (regs_host_cfg.response_timeout),
        .dom_pwr_on           (dom_pwr_on[d]),
        .win_tx_room          (win_tx_room[d]),
        .win_tx_free_words    (win_tx_free_words[d]),
        .win_tx_barrier       (win_tx_barrier[d]),
        .win_tx_sync_need     (win_tx_sync_need[d]),
        .win_tx_discard       (win_tx_discard[d]),
        .win_tx_empty         (win_tx_empty[d]),
        .win_tx_resend_ready  (win_tx_resend_ready[d]),
        .win_tx_tail_seq      (win_tx_tail_seq[d]),
        .win_tx_resend        (win_tx_resend[d]),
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
  // Response parser
  // ==========================================================================

  jlb_snet_host_rx u_rx (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ring_host_flit           (ring_host_flit),
      .rx_win_rsp_p             (rx_win_rsp_p),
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
  always_comb begin
    cpl_valid_d = '0;
    cpl_d = '0;
    for (int d = 0; d < NumDomains; d++) begin
      if (win_cpl_valid[d] && win_cpl_chan[d] == ChanW'(d)) begin
        cpl_valid_d[d] = 1'b1;
        cpl_d[d] = win_cpl[d];
      end
      if (win_cpl_valid[d] && win_cpl_chan[d] == ChanW'(ExtChannel)) begin
        cpl_valid_d[ExtChannel] = 1'b1;
        cpl_d[ExtChannel] = win_cpl[d];
      end
    end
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

  assign host_chan_cpl_valid = cpl_valid_q;
  assign host_chan_cpl       = cpl_q;

  // ==========================================================================
  // Status outputs
  // ==========================================================================

  logic [NumDomains-1:0] link_error_q;
  logic [NumDomains-1:0] power_fail_q;
  logic [NumDomains-1:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_error_q <= '0;
      power_fail_q <= '0;
      idle_q       <= '1;
    end else begin
      link_error_q <= win_link_error_p;
      power_fail_q <= win_power_fail_p;
      idle_q       <= win_tx_empty & ~tx_busy_dom & ~tx_offer_dom;
    end
  end

  assign host_regs_link_error_p = link_error_q;
  assign host_regs_power_fail_p = power_fail_q;
  assign host_sched_idle        = idle_q;

endmodule
