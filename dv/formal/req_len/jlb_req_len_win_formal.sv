// ============================================================================
// jlb_req_len_win_formal.sv
// Formal harness for resend lengths in a host window
// ============================================================================

module jlb_req_len_win_formal
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [    AttemptW-1:0] attempt_limit,
    input logic [    TimeoutW-1:0] response_timeout,
    input logic                    pwr_on,
    input logic                    alloc_p,
    input win_alloc_t              alloc,
    input logic                    take_p,
    input logic                    replay_wr_p,
    input logic [       RingW-1:0] replay_wr_data,
    input logic [  ReplayPtrW-1:0] replay_rd_ptr,
    input logic                    rsp_p,
    input host_rsp_t               rsp,
    input logic [        SeqW-1:0] watch_seq
);

  // ==========================================================================
  // Reset in the first cycle, then at any time
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                    room;
  logic [ReplayCountW-1:0] free_words;
  logic                    barrier;
  logic                    sync_need;
  logic                    discard;
  logic                    empty;
  logic                    resend_ready;
  logic [        SeqW-1:0] tail_seq;
  win_resend_t             resend;
  logic [NumDomains-1:0]   members;
  logic [       RingW-1:0] replay_rd_data;
  logic                    cpl_valid;
  logic [       ChanW-1:0] cpl_chan;
  chan_cpl_t               cpl;
  logic                    link_error_p;
  logic                    power_fail_p;

  jlb_snet_host_window u_win (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_attempt_limit    (attempt_limit),
      .cfg_response_timeout (response_timeout),
      .dom_pwr_on           (pwr_on),
      .win_tx_room          (room),
      .win_tx_free_words    (free_words),
      .win_tx_barrier       (barrier),
      .win_tx_sync_need     (sync_need),
      .win_tx_discard       (discard),
      .win_tx_empty         (empty),
      .win_tx_resend_ready  (resend_ready),
      .win_tx_tail_seq      (tail_seq),
      .win_tx_resend        (resend),
      .win_tx_members       (members),
      .tx_win_alloc_p       (alloc_p),
      .tx_win_alloc         (alloc),
      .tx_win_take_p        (take_p),
      .tx_win_replay_wr_p   (replay_wr_p),
      .tx_win_replay_wr_data(replay_wr_data),
      .tx_win_replay_rd_ptr (replay_rd_ptr),
      .win_tx_replay_rd_data(replay_rd_data),
      .rx_win_rsp_p         (rsp_p),
      .rx_win_rsp           (rsp),
      .win_cpl_valid        (cpl_valid),
      .win_cpl_chan         (cpl_chan),
      .win_cpl              (cpl),
      .win_link_error_p     (link_error_p),
      .win_power_fail_p     (power_fail_p)
  );

  // ==========================================================================
  // Builder rules
  // ==========================================================================

  // The builder allocates only into a window with room and resends only a
  // ready entry. The host checker's window depth assertion covers the first.
  always_comb begin
    if (rst_n && alloc_p) assume (room);
    if (rst_n && take_p) assume (resend_ready);
  end

  // ==========================================================================
  // One watched sequence number
  // ==========================================================================

  logic [SeqW-1:0] watch_seq_q;
  logic            watch_valid_q;
  pkt_op_e         watch_op_q;
  logic [LenW-1:0] watch_len_q;

  always_ff @(posedge clk) watch_seq_q <= watch_seq;

  always_comb begin
    if (started_q) assume (watch_seq == watch_seq_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid_q <= 1'b0;
      watch_op_q    <= OP_WRITE;
      watch_len_q   <= '0;
    end else if (alloc_p && (tail_seq == watch_seq)) begin
      watch_valid_q <= 1'b1;
      watch_op_q    <= alloc.op;
      watch_len_q   <= alloc.len;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n && take_p && (resend.seq == watch_seq)) begin
      a_resend_allocated : assert (watch_valid_q);
      a_resend_len : assert ((resend.op == watch_op_q) && (resend.len == watch_len_q));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{free_words, barrier, sync_need, discard, empty, resend.addr,
                            resend.ptr, replay_rd_data, cpl_valid, cpl_chan, cpl, link_error_p,
                            power_fail_p, members, resend.mask};

endmodule
