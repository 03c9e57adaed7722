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
    input logic      [ 8:0]       int_status_q,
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
    input logic                   sched_regs_fail_valid_p,
    input fail_log_entry_t        sched_regs_fail,
    input logic                   log_taken_p,
    input fail_log_entry_t        log_entry,
    input logic                   log_pop_p,
    input logic                   log_valid,
    input fail_log_entry_t        log_head,
    input logic      [ 4:0]       log_level,
    input logic                   chain_kept_p,
    input logic                   chain_overflow,
    input logic      [ 2:0]       chain_level,
    input logic                   irq,
    input logic                   fc_alarm
);

  localparam int unsigned CfgInject = 11;
  localparam int unsigned CfgIntEnable = 12;
  localparam logic [11:0] AddrInject = 12'h038;
  localparam int unsigned IntFailLog = 3;
  localparam int unsigned IntChainOverflow = 8;
  localparam int unsigned FailLogDepth = 16;
  localparam int unsigned ChainLogDepth = 4;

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
      (int_status_q & cfg_q[CfgIntEnable][8:0]) != '0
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

  // ==========================================================================
  // Fail log and chain log pairing
  // ==========================================================================

  logic       fail_pop;
  logic       head_chain_pop;
  logic       fail_room;
  logic       chain_room;
  logic       expect_taken;
  logic       expect_kept;
  logic       vector_dropped;
  logic [4:0] flagged_q;

  assign fail_pop       = log_pop_p && log_valid;
  assign head_chain_pop = fail_pop && log_head.chain;
  assign fail_room      = (log_level != 5'(FailLogDepth)) || fail_pop;
  assign chain_room     = (chain_level != 3'(ChainLogDepth)) || head_chain_pop;
  assign expect_taken   = sched_regs_fail_valid_p && fail_room;
  assign expect_kept    = expect_taken && sched_regs_fail.chain && chain_room;
  assign vector_dropped = expect_taken && sched_regs_fail.chain && !chain_room;

  // Flagged entries in the fail log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_q <= '0;
    end else begin
      flagged_q <= flagged_q + 5'(log_taken_p && log_entry.chain) - 5'(head_chain_pop);
    end
  end

  a_entry_taken :
  assert property (@(posedge clk) disable iff (!rst_n) log_taken_p == expect_taken);

  a_vector_kept :
  assert property (@(posedge clk) disable iff (!rst_n) chain_kept_p == expect_kept);

  a_vector_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    chain_kept_p |-> (log_taken_p && sched_regs_fail.chain));

  a_stored_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_taken_p |-> (log_entry.chain == chain_kept_p));

  a_chain_level_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(chain_level) == flagged_q);

  a_chain_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    (chain_level == ($past(chain_level) + 3'($past(chain_kept_p)) -
                     3'($past(head_chain_pop)))));

  // FAIL_LOG follows the entries written
  a_fail_log_int_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_taken_p |=> int_status_q[IntFailLog]);

  a_fail_log_int_only_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!int_status_q[IntFailLog] && !log_taken_p) |=> !int_status_q[IntFailLog]);

  a_chain_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    vector_dropped |=> (chain_overflow && int_status_q[IntChainOverflow]));

  a_chain_overflow_until_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chain_overflow && !(head_chain_pop && (chain_level == 3'd1) && !chain_kept_p)) |=>
      chain_overflow);

  c_fail_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_taken_p && fail_pop && (log_level == 5'(FailLogDepth)));
  c_chain_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      chain_kept_p && head_chain_pop && (chain_level == 3'(ChainLogDepth)));
  c_vector_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) vector_dropped);
  c_entry_dropped_fail_log_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_regs_fail_valid_p && !log_taken_p && !int_status_q[IntFailLog]);
  c_entry_dropped_with_vector :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_regs_fail_valid_p && sched_regs_fail.chain && !log_taken_p);

  // Only the chain flag of the entries is checked here
  logic unused_entry_fields;
  assign unused_entry_fields = ^{sched_regs_fail, log_entry, log_head};

endmodule

bind jlb_regs jlb_regs_chk u_jlb_regs_chk (.*);
