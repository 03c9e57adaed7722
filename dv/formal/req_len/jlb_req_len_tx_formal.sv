// ============================================================================
// jlb_req_len_tx_formal.sv
// Formal harness for request header lengths in the ring host
// ============================================================================

module jlb_req_len_tx_formal
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            inject_arm,
    input pkt_op_e                                         inject_op,
    input logic        [      NodeW-1:0]                   inject_dst,
    input logic        [NumChannels-1:0]                   req_valid,
    input logic        [NumChannels-1:0][       RingW-1:0] req_data,
    input logic        [    NumDest-1:0]                   win_room,
    input logic        [    NumDest-1:0][ReplayCountW-1:0] win_free_words,
    input logic        [    NumDest-1:0]                   win_barrier,
    input logic        [    NumDest-1:0]                   win_sync_need,
    input logic        [    NumDest-1:0]                   win_discard,
    input logic        [    NumDest-1:0]                   win_empty,
    input logic        [    NumDest-1:0]                   win_resend_ready,
    input logic        [    NumDest-1:0][        SeqW-1:0] win_tail_seq,
    input win_resend_t [    NumDest-1:0]                   win_resend,
    input logic        [    NumDest-1:0][       RingW-1:0] win_replay_rd_data,
    input logic                                            grp_reject,
    input logic                                            ext_cpl_done_p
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

  logic                                    inject_done_p;
  logic       [NumChannels-1:0]            req_ready;
  logic       [    NumDest-1:0]            alloc_p;
  win_alloc_t                              alloc;
  logic       [    NumDest-1:0]            take_p;
  logic       [    NumDest-1:0]            replay_wr_p;
  logic       [       RingW-1:0]           replay_wr_data;
  logic       [  ReplayPtrW-1:0]           replay_rd_ptr;
  logic                                    reject_p;
  pkt_op_e                                 reject_op;
  logic       [    NumDest-1:0]            busy_dom;
  logic       [    NumDest-1:0]            offer_dom;
  logic       [ NumDomains-1:0]            busy_members;
  ring_flit_t                              ring_flit;

  jlb_snet_host_tx u_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_inject_arm         (inject_arm),
      .cfg_inject_op          (inject_op),
      .cfg_inject_dst         (inject_dst),
      .host_regs_inject_done_p(inject_done_p),
      .chan_host_req_valid    (req_valid),
      .chan_host_req_data     (req_data),
      .host_chan_req_ready    (req_ready),
      .win_tx_room            (win_room),
      .win_tx_free_words      (win_free_words),
      .win_tx_barrier         (win_barrier),
      .win_tx_sync_need       (win_sync_need),
      .win_tx_discard         (win_discard),
      .win_tx_empty           (win_empty),
      .win_tx_resend_ready    (win_resend_ready),
      .win_tx_tail_seq        (win_tail_seq),
      .win_tx_resend          (win_resend),
      .win_tx_replay_rd_data  (win_replay_rd_data),
      .grp_tx_reject          (grp_reject),
      .tx_win_alloc_p         (alloc_p),
      .tx_win_alloc           (alloc),
      .tx_win_take_p          (take_p),
      .tx_win_replay_wr_p     (replay_wr_p),
      .tx_win_replay_wr_data  (replay_wr_data),
      .tx_win_replay_rd_ptr   (replay_rd_ptr),
      .ext_cpl_done_p         (ext_cpl_done_p),
      .tx_ext_reject_p        (reject_p),
      .tx_ext_reject_op       (reject_op),
      .tx_busy_dom            (busy_dom),
      .tx_offer_dom           (offer_dom),
      .tx_busy_members        (busy_members),
      .host_ring_flit         (ring_flit)
  );

  // ==========================================================================
  // Sources of the cycle before
  // ==========================================================================

  // A beat counts as taken on ready alone. With free inputs the channel may
  // drop valid under a selected request, which the channel rules forbid.

  logic        [NumChannels-1:0] take_chan;
  chan_cmd_t   [NumChannels-1:0] cmd;
  logic        [NumChannels-1:0] take_chan_q;
  chan_cmd_t   [NumChannels-1:0] cmd_q;
  logic        [    NumDest-1:0] take_q;
  win_resend_t [    NumDest-1:0] resend_q;
  pkt_hdr_t                      header;

  assign take_chan = req_ready;
  assign header    = pkt_hdr_t'(ring_flit.data);

  always_comb begin
    for (int c = 0; c < NumChannels; c++) cmd[c] = chan_cmd_t'(req_data[c]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_chan_q <= '0;
      take_q      <= '0;
    end else begin
      take_chan_q <= take_chan;
      take_q      <= take_p;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q    <= cmd;
    resend_q <= win_resend;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The group stream sends a WRITE as GWRITE and a SYNC as GSYNC
  function automatic pkt_op_e sent_op(input pkt_op_e op, input bit group);
    if (!group) return op;
    return (op == OP_SYNC) ? OP_GSYNC : OP_GWRITE;
  endfunction

  // A header sent on a channel beat carries that beat's op and length
  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    always_comb begin
      if (rst_n && ring_flit.valid && ring_flit.sop && take_chan_q[c]) begin
        a_new_header :
        assert ((header.op == sent_op(cmd_q[c].op, c == GroupChannel)) &&
                (header.len == cmd_q[c].len));
      end
    end
  end

  // A resend header carries the window entry's op, seq and length
  for (genvar d = 0; d < NumDest; d++) begin : g_dom
    always_comb begin
      if (rst_n && take_q[d]) begin
        a_resend_header :
        assert (ring_flit.valid && ring_flit.sop &&
                (header.op == sent_op(resend_q[d].op, d == GroupDest)) &&
                (header.seq == resend_q[d].seq) && (header.len == resend_q[d].len));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // every WRITE or READ header has one of these two sources
      if (ring_flit.valid && ring_flit.sop && (header.op != OP_SYNC) && (header.op != OP_GSYNC)) begin
        a_header_source : assert ((take_chan_q != '0) || (take_q != '0));
      end

      // the window records the op and length of the beat taken with it
      if ((alloc_p != '0) && (alloc.op != OP_SYNC)) begin
        a_alloc_len :
        assert (req_ready[alloc.chan] && (alloc.op == cmd[alloc.chan].op) &&
                (alloc.len == cmd[alloc.chan].len));
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{inject_done_p, replay_wr_p, replay_wr_data, replay_rd_ptr, reject_p,
                            reject_op, busy_dom, offer_dom, busy_members};

endmodule
