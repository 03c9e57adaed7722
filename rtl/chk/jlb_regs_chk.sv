// ============================================================================
// jlb_regs_chk.sv
// Register block assertions, bound to jlb_regs
// ============================================================================

module jlb_regs_chk
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic      [11:0]       apb_paddr,
    input logic      [31:0]       apb_pwdata,
    input logic      [ 3:0]       apb_pstrb,
    input logic                   host_regs_inject_done_p,
    input host_cfg_t              regs_host_cfg,
    input logic      [15:0]       cfg_parity_bad,
    input logic      [ 7:0]       int_status_q,
    input logic      [ 3:0]       alarm_status_q,
    input logic      [15:0][31:0] cfg_q,
    input logic                   sched_regs_repair_p,
    input verdict_e               sched_regs_repair_verdict,
    input logic [NumDomains-1:0]  sched_regs_power_return_p,
    input logic [NumDomains-1:0]  regs_sched_repair_req_p,
    input logic                   host_regs_group_link_error_p,
    input logic      [ 7:0]       group_link_error_count_q,
    input logic                   sched_regs_launch_skip_p,
    input logic      [15:0]       launch_skip_count_q,
    input logic                   irq,
    input logic                   fc_alarm
);

  localparam int unsigned CfgInject = 11;
  localparam int unsigned CfgIntEnable = 12;
  localparam logic [11:0] AddrInject = 12'h038;

  // ==========================================================================
  // APB protocol
  // ==========================================================================

  // Ready is low in reset and high from the first cycle after the release
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  a_pready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_pready);

  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable) |-> $past(
      apb_psel && (!apb_penable || !apb_pready)
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable) |-> ($stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  ))));

  // ==========================================================================
  // Parity, alarm and interrupt
  // ==========================================================================

  a_parity_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_parity_bad != '0) |-> ##2 (alarm_status_q[1] && int_status_q[1]));

  a_alarm_output :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (fc_alarm == $past(
      alarm_status_q != '0
  )));

  a_irq_output :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq == $past(
      (int_status_q & cfg_q[CfgIntEnable][7:0]) != '0
  )));

  // A failed repair and a power return each set their interrupt and alarm
  logic repair_failed;
  assign repair_failed = sched_regs_repair_p && ((sched_regs_repair_verdict == VERDICT_FAIL) ||
                                                 (sched_regs_repair_verdict == VERDICT_ERROR));

  a_repair_fail_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
    repair_failed |=> (int_status_q[6] && alarm_status_q[2]));

  a_power_return_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_regs_power_return_p != '0) |=> (int_status_q[7] && alarm_status_q[3]));

  // ==========================================================================
  // Error injection arm
  // ==========================================================================

  logic inject_write;
  assign inject_write = apb_psel && apb_penable && apb_pwrite && apb_pstrb[0] &&
                        ({apb_paddr[11:2], 2'b00} == AddrInject);

  a_inject_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_regs_inject_done_p && !inject_write) |=> !regs_host_cfg.inject_arm);

  a_inject_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    inject_write |=> (regs_host_cfg.inject_arm == $past(
      apb_pwdata[0]
  )));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && apb_pslverr);
  c_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_parity_bad != '0);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) fc_alarm);
  c_inject_done :
  cover property (@(posedge clk) disable iff (!rst_n) host_regs_inject_done_p);
  c_repair_req :
  cover property (@(posedge clk) disable iff (!rst_n) regs_sched_repair_req_p != '0);
  c_repair_failed :
  cover property (@(posedge clk) disable iff (!rst_n) repair_failed);

  logic unused_inputs;
  assign unused_inputs = ^{apb_pslverr, cfg_q[CfgInject], apb_pstrb, regs_host_cfg};

  // ==========================================================================
  // Group link errors
  // ==========================================================================

  a_group_link_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    (group_link_error_count_q == ($past(group_link_error_count_q) +
                                  8'($past(host_regs_group_link_error_p) &&
                                     ($past(group_link_error_count_q) != '1)))));

  c_group_link_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    host_regs_group_link_error_p && (group_link_error_count_q == '1));

  // ==========================================================================
  // Launch rule skips
  // ==========================================================================

  a_launch_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    (launch_skip_count_q == ($past(launch_skip_count_q) +
                             16'($past(sched_regs_launch_skip_p) &&
                                 ($past(launch_skip_count_q) != '1)))));

  c_launch_skip_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_regs_launch_skip_p && (launch_skip_count_q == '1));

endmodule

bind jlb_regs jlb_regs_chk u_jlb_regs_chk (.*);
