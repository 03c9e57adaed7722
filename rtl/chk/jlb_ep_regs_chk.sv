// ============================================================================
// jlb_ep_regs_chk.sv
// Assertions for group writes to the endpoint registers
// ============================================================================

module jlb_ep_regs_chk
  import jlb_pkg::*;
#(
    parameter logic ScanEnOneCycle = 1'b1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_ep_wr_valid,
    input logic                      link_ep_wr_group,
    input logic       [RegAddrW-1:0] link_ep_wr_addr,
    input logic       [   RingW-1:0] link_ep_wr_data,
    input logic                      member_q,
    input logic                      sess_regs_end_p,
    input logic                      seed_push,
    input logic                      golden_push,
    input logic                      push_refused,
    input logic                      cfg_write,
    input logic                      mask_write,
    input logic                      setup_write,
    input logic                      regs_sess_go_p,
    input logic                      start_write,
    input ep_ctrl_t                  wr_ctrl,
    input resp_code_e                word_code,
    input logic                      sess_regs_active,
    input logic                      sess_regs_abort,
    input logic                      start_invalid,
    input logic                      regs_sess_start_p,
    input ep_cfg0_t                  cfg0_q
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
  c_group_repair_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ep_wr_valid && link_ep_wr_group && (link_ep_wr_addr == EpCtrl) && wr_ctrl.start &&
      (wr_ctrl.kind == KIND_REPAIR));

endmodule

bind jlb_ep_regs jlb_ep_regs_chk #(
    .ScanEnOneCycle(ScanEnOneCycle)
) u_jlb_ep_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_ep_wr_valid (link_ep_wr_valid),
    .link_ep_wr_group (link_ep_wr_group),
    .link_ep_wr_addr  (link_ep_wr_addr),
    .link_ep_wr_data  (link_ep_wr_data),
    .member_q         (member_q),
    .sess_regs_end_p  (sess_regs_end_p),
    .seed_push        (seed_push),
    .golden_push      (golden_push),
    .push_refused     (push_refused),
    .cfg_write        (cfg_write),
    .mask_write       (mask_write),
    .setup_write      (setup_write),
    .regs_sess_go_p   (regs_sess_go_p),
    .start_write      (start_write),
    .wr_ctrl          (wr_ctrl),
    .word_code        (word_code),
    .sess_regs_active (sess_regs_active),
    .sess_regs_abort  (sess_regs_abort),
    .start_invalid    (start_invalid),
    .regs_sess_start_p(regs_sess_start_p),
    .cfg0_q           (cfg0_q)
);
