// ============================================================================
// jlb_ep_regs_chk.sv
// Assertions for endpoint register writes and reads
// ============================================================================

module jlb_ep_regs_chk
  import jlb_pkg::*;
#(
    parameter logic ScanEnOneCycle = 1'b1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    link_ep_wr_valid,
    input logic                                    link_ep_wr_group,
    input logic       [   RegAddrW-1:0]            link_ep_wr_addr,
    input logic       [      RingW-1:0]            link_ep_wr_data,
    input logic                                    member_q,
    input logic                                    sess_regs_end_p,
    input logic                                    seed_push,
    input logic                                    golden_push,
    input logic                                    push_refused,
    input logic                                    cfg_write,
    input logic                                    mask_write,
    input logic                                    setup_write,
    input logic                                    regs_sess_go_p,
    input logic                                    start_write,
    input ep_ctrl_t                                wr_ctrl,
    input resp_code_e                              word_code,
    input logic                                    sess_regs_active,
    input logic                                    sess_regs_abort,
    input logic                                    start_invalid,
    input logic                                    regs_sess_start_p,
    input ep_cfg0_t                                cfg0_q,
    input logic                                    link_ep_rd_valid,
    input logic       [   RegAddrW-1:0]            link_ep_rd_addr,
    input logic       [            2:0]            link_ep_rd_len,
    input logic       [ MaxReadLen-1:0][RingW-1:0] ep_link_rd_data,
    input resp_code_e                              ep_link_rd_code,
    input logic                                    sess_regs_dp_started,
    input logic                                    cmp_ep_fail_valid,
    input logic                                    cmp_ep_fail_head_chain,
    input logic       [  NumChains-1:0]            cmp_ep_chain_head,
    input logic       [ChainCountW-1:0]            cmp_ep_chain_count
);

  // ==========================================================================
  // Member flag
  // ==========================================================================

  logic push_addr;
  logic discard;
  logic member_write;

  assign push_addr = (link_ep_wr_addr == EpSeedPush) || (link_ep_wr_addr == EpGoldenPush);
  assign discard = link_ep_wr_valid && link_ep_wr_group && !member_q && push_addr;
  assign member_write = link_ep_wr_valid && (cfg_write || mask_write || setup_write);

  a_member_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_write && link_ep_wr_group && !sess_regs_end_p |=> member_q)
  else $error("applied group configuration write left the member flag clear");

  a_member_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_write && !link_ep_wr_group |=> !member_q)
  else $error("applied own configuration write left the member flag set");

  a_member_cleared_by_end :
  assert property (@(posedge clk) disable iff (!rst_n) sess_regs_end_p |=> !member_q)
  else $error("member flag set after ENDED");

  a_member_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !member_write && !sess_regs_end_p |=> $stable(
      member_q
  ))
  else $error("member flag changed without a configuration write or ENDED");

  a_discard_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |-> !seed_push && !golden_push && !push_refused && (word_code == RESP_OK))
  else $error("group push applied or refused at an endpoint outside the group");

  a_own_push_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && !link_ep_wr_group && push_addr |->
      seed_push || golden_push || push_refused)
  else $error("own push discarded");

  // ==========================================================================
  // START and GO
  // ==========================================================================

  a_group_repair_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && link_ep_wr_group && (link_ep_wr_addr == EpCtrl) && wr_ctrl.start &&
      (wr_ctrl.kind == KIND_REPAIR) |-> !start_write)
  else $error("repair START accepted from the group stream");

  a_go_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sess_go_p |-> link_ep_wr_valid && (link_ep_wr_addr == EpGo) && link_ep_wr_data[0])
  else $error("GO pulse without a write of EP_GO bit 0");

  a_go_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && (link_ep_wr_addr == EpGo) |-> (word_code == RESP_OK))
  else $error("EP_GO write answered with a refusal");

  // ==========================================================================
  // Launch rule
  // ==========================================================================

  logic ctrl_start;
  logic launch_violation;
  logic launch_refusal;

  assign ctrl_start = link_ep_wr_valid && (link_ep_wr_addr == EpCtrl) && wr_ctrl.start;
  assign launch_violation = !ScanEnOneCycle && (wr_ctrl.kind == KIND_LOGIC) &&
      (cfg0_q.launch_shift || (cfg0_q.settle == '0));
  assign launch_refusal = ctrl_start && launch_violation;

  a_launch_refusal_starts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_refusal |-> !start_write && !regs_sess_start_p)
  else $error("START that breaks the launch rule was accepted");

  // The abort line, the START checks and an active session keep their codes
  a_launch_refusal_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_refusal && !sess_regs_abort && !start_invalid && !sess_regs_active |->
      (word_code == RESP_SCAN_EN))
  else $error("START that breaks the launch rule not answered RESP_SCAN_EN");

  a_scan_en_code_only_for_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && (word_code == RESP_SCAN_EN) |->
      launch_refusal && !sess_regs_abort && !start_invalid && !sess_regs_active)
  else $error("RESP_SCAN_EN without a START that breaks the launch rule");

  a_cfg0_held_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) sess_regs_active |=> $stable(cfg0_q))
  else $error("EP_CFG0 changed during a session");

  a_cfg_busy_in_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && sess_regs_active &&
      (link_ep_wr_addr inside {EpCfg0, EpCfg1, EpCfg2}) |-> (word_code == RESP_BUSY))
  else $error("configuration write during a session not answered RESP_BUSY");

  // ==========================================================================
  // Fail head chain flag and chain registers
  // ==========================================================================

  localparam int unsigned ChainIdxW = $clog2(ChainWords);
  localparam logic [RegAddrW-1:0] ChainLast = EpChainBase + RegAddrW'(ChainWords - 1);

  sess_kind_e                   kind_q;
  logic                         vector_shown;
  logic                         vector_shown_q;
  logic       [ChainCountW-1:0] count_shown;
  logic       [ChainCountW-1:0] count_shown_q;
  logic       [ MaxReadLen-1:0] chain_read;
  logic       [ MaxReadLen-1:0] chain_or_unused;
  logic       [ MaxReadLen-1:0] head_read;
  logic       [ MaxReadLen-1:0] buffers_read;
  logic       [ MaxReadLen-1:0][RingW-1:0] head_word_q;

  // Kind of the last accepted START, which picks the fail FIFO that is shown
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= KIND_LOGIC;
    end else if (regs_sess_start_p) begin
      kind_q <= wr_ctrl.kind;
    end
  end

  assign vector_shown = sess_regs_dp_started && cmp_ep_fail_valid && cmp_ep_fail_head_chain &&
      (kind_q != KIND_MEMORY);
  assign count_shown = sess_regs_dp_started ? cmp_ep_chain_count : '0;

  // Expected fields, taken with the read request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_shown_q <= 1'b0;
      count_shown_q  <= '0;
    end else if (link_ep_rd_valid) begin
      vector_shown_q <= vector_shown;
      count_shown_q  <= count_shown;
    end
  end

  for (genvar port = 0; port < MaxReadLen; port++) begin : g_port
    logic [ RegAddrW-1:0] addr;
    logic                 used;
    logic [ChainIdxW-1:0] word_index;
    logic [    RingW-1:0] head_word;

    assign addr = link_ep_rd_addr + RegAddrW'(port);
    assign used = (3'(port) < link_ep_rd_len);
    assign chain_read[port] = used && (addr >= EpChainBase) && (addr <= ChainLast);
    assign chain_or_unused[port] = chain_read[port] || !used;
    assign head_read[port] = used && (addr == EpFailHead);
    assign buffers_read[port] = used && (addr == EpBuffers);
    assign word_index = ChainIdxW'(addr - EpChainBase);
    assign head_word = cmp_ep_chain_head[RingW*word_index+:RingW];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_word_q[port] <= '0;
      end else if (link_ep_rd_valid) begin
        head_word_q[port] <= head_word;
      end
    end

    a_chain_zero_without_vector :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_ep_rd_valid && chain_read[port] && !vector_shown |=> (ep_link_rd_data[port] == '0))
    else $error("chain register read nonzero while the fail head has no vector");

    a_chain_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_ep_rd_valid && chain_read[port] && vector_shown |=>
        (ep_link_rd_data[port] == head_word_q[port]))
    else $error("chain register read differs from the chain buffer head");

    a_fail_head_chain_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_ep_rd_valid && head_read[port] |=> (ep_link_rd_data[port][28] == vector_shown_q))
    else $error("EP_FAIL_HEAD0 chain flag differs from the fail head");

    a_memory_head_no_chain :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_ep_rd_valid && head_read[port] && (kind_q == KIND_MEMORY) |=> !ep_link_rd_data[port][28])
    else $error("EP_FAIL_HEAD0 chain flag set for a memory head");

    a_chain_count_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_ep_rd_valid && buffers_read[port] |=> (ep_link_rd_data[port][21:20] == count_shown_q))
    else $error("EP_BUFFERS chain_count differs from the chain buffer");
  end

  a_chain_read_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ep_rd_valid && (chain_or_unused == '1) |=> (ep_link_rd_code == RESP_OK))
  else $error("READ inside the chain registers not answered RESP_OK");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_start_scan_en_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && (word_code == RESP_SCAN_EN));

  c_seed_push_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) discard && (link_ep_wr_addr == EpSeedPush));
  c_golden_push_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) discard && (link_ep_wr_addr == EpGoldenPush));
  c_group_push_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && link_ep_wr_group && (seed_push || golden_push));
  c_member_cleared_by_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      member_write && !link_ep_wr_group && member_q);
  c_member_cleared_by_end :
  cover property (@(posedge clk) disable iff (!rst_n) sess_regs_end_p && member_q);
  c_chain_read_vector :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_rd_valid && chain_read[0] && vector_shown && (cmp_ep_chain_head != '0));
  c_chain_read_four :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_rd_valid && (chain_read == '1) && vector_shown);
  c_chain_count_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      sess_regs_dp_started && (cmp_ep_chain_count == ChainCountW'(ChainBufDepth)));
  c_group_repair_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && link_ep_wr_group && (link_ep_wr_addr == EpCtrl) && wr_ctrl.start &&
      (wr_ctrl.kind == KIND_REPAIR));

endmodule

bind jlb_ep_regs jlb_ep_regs_chk #(
    .ScanEnOneCycle(ScanEnOneCycle)
) u_jlb_ep_regs_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .link_ep_wr_valid      (link_ep_wr_valid),
    .link_ep_wr_group      (link_ep_wr_group),
    .link_ep_wr_addr       (link_ep_wr_addr),
    .link_ep_wr_data       (link_ep_wr_data),
    .member_q              (member_q),
    .sess_regs_end_p       (sess_regs_end_p),
    .seed_push             (seed_push),
    .golden_push           (golden_push),
    .push_refused          (push_refused),
    .cfg_write             (cfg_write),
    .mask_write            (mask_write),
    .setup_write           (setup_write),
    .regs_sess_go_p        (regs_sess_go_p),
    .start_write           (start_write),
    .wr_ctrl               (wr_ctrl),
    .word_code             (word_code),
    .sess_regs_active      (sess_regs_active),
    .sess_regs_abort       (sess_regs_abort),
    .start_invalid         (start_invalid),
    .regs_sess_start_p     (regs_sess_start_p),
    .cfg0_q                (cfg0_q),
    .link_ep_rd_valid      (link_ep_rd_valid),
    .link_ep_rd_addr       (link_ep_rd_addr),
    .link_ep_rd_len        (link_ep_rd_len),
    .ep_link_rd_data       (ep_link_rd_data),
    .ep_link_rd_code       (ep_link_rd_code),
    .sess_regs_dp_started  (sess_regs_dp_started),
    .cmp_ep_fail_valid     (cmp_ep_fail_valid),
    .cmp_ep_fail_head_chain(cmp_ep_fail_head_chain),
    .cmp_ep_chain_head     (cmp_ep_chain_head),
    .cmp_ep_chain_count    (cmp_ep_chain_count)
);
