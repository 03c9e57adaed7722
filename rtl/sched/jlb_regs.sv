// ============================================================================
// jlb_regs.sv
// APB4 register block with byte parity
// ============================================================================

module jlb_regs
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [          31:0] RepairBaseReset = '0,
    parameter logic [NumDomains-1:0] RepairAutoReset = '0,
    parameter logic [NumDomains-1:0] ScanEnOneCycle  = '1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // APB4 target
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic            [          11:0] apb_paddr,
    input  logic            [          31:0] apb_pwdata,
    input  logic            [           3:0] apb_pstrb,
    input  logic            [           2:0] apb_pprot,
    output logic            [          31:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
    // ring host
    output host_cfg_t                        regs_host_cfg,
    input  logic                             host_regs_inject_done_p,
    input  logic                             host_regs_undeliverable_p,
    input  logic            [NumDomains-1:0] host_regs_link_error_p,
    input  logic            [NumDomains-1:0] host_regs_power_fail_p,
    input  logic                             host_regs_group_link_error_p,
    // scheduler
    output sched_cfg_t                       regs_sched_cfg,
    output logic                             regs_sched_sw_start_p,
    output logic                             regs_sched_sw_abort_p,
    input  sched_state_t                     sched_regs_state,
    input  logic                             sched_regs_start_refused_p,
    input  logic                             sched_regs_overrun_p,
    input  logic                             sched_regs_prog_end_p,
    input  prog_result_e                     sched_regs_prog_result,
    input  logic                             sched_regs_prog_alarm_p,
    input  logic                             sched_regs_verdict_p,
    input  logic            [   DomIdxW-1:0] sched_regs_verdict_domain,
    input  verdict_e                         sched_regs_verdict,
    input  logic                             sched_regs_fail_valid_p,
    input  fail_log_entry_t                  sched_regs_fail,
    input  logic            [ NumChains-1:0] sched_regs_chain,
    input  logic                             sched_regs_axi_error_p,
    input  logic                             sched_regs_axi_stray_p,
    output logic            [NumDomains-1:0] regs_sched_repair_req_p,
    input  logic            [NumDomains-1:0] sched_regs_repair_pending,
    input  logic                             sched_regs_repair_p,
    input  logic            [   DomIdxW-1:0] sched_regs_repair_domain,
    input  verdict_e                         sched_regs_repair_verdict,
    input  logic                             sched_regs_mem_flags_p,
    input  logic            [   DomIdxW-1:0] sched_regs_mem_flags_domain,
    input  logic            [NumMemories-1:0] sched_regs_mem_flags,
    input  logic            [NumDomains-1:0] sched_regs_mem_flags_clear_p,
    input  logic            [NumDomains-1:0] sched_regs_power_return_p,
    input  group_status_t                    sched_regs_group_status,
    input  logic                             sched_regs_launch_skip_p,
    input  logic            [NumDomains-1:0] dom_repair_done,
    // external access
    input  logic                             auth_regs_unlocked,
    input  logic                             auth_regs_lockout,
    input  logic            [           1:0] auth_regs_fail_count,
    // interrupt and fault collector alarm
    output logic                             irq,
    output logic                             fc_alarm
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrVerdict0 = 12'h040;
  localparam logic [11:0] AddrOverrun = 12'h050;
  localparam logic [11:0] AddrLinkErrors = 12'h054;
  localparam logic [11:0] AddrUndeliverable = 12'h058;
  localparam logic [11:0] AddrAxiErrors = 12'h05C;
  localparam logic [11:0] AddrFailLog0 = 12'h060;
  localparam logic [11:0] AddrFailLog1 = 12'h064;
  localparam logic [11:0] AddrFailLog2 = 12'h068;
  localparam logic [11:0] AddrFailLog3 = 12'h06C;
  localparam logic [11:0] AddrFailPop = 12'h070;
  localparam logic [11:0] AddrIntStatus = 12'h080;
  localparam logic [11:0] AddrIntClear = 12'h088;
  localparam logic [11:0] AddrAlarmStatus = 12'h090;
  localparam logic [11:0] AddrAlarmClear = 12'h094;
  localparam logic [11:0] AddrParityTest = 12'h0A0;
  localparam logic [11:0] AddrParityStatus = 12'h0A4;
  localparam logic [11:0] AddrAuthStatus = 12'h0A8;
  localparam logic [11:0] AddrPowerFails = 12'h0B4;
  localparam logic [11:0] AddrScanEnOneCycle = 12'h0B8;
  localparam logic [11:0] AddrLaunchSkips = 12'h0BC;
  localparam logic [11:0] AddrRepairReq = 12'h0CC;
  localparam logic [11:0] AddrRepairStatus = 12'h0D0;
  localparam logic [11:0] AddrMemFlags = 12'h0D4;
  localparam logic [11:0] AddrGroupStatus = 12'h0E0;
  localparam logic [11:0] AddrGroupLinkErrors = 12'h0E4;
  localparam logic [11:0] AddrChainLog0 = 12'h100;
  localparam logic [11:0] AddrChainStatus = 12'h140;

  localparam logic [31:0] IdValue = 32'h4A4C_5301;

  // Writable registers, all parity protected
  localparam int unsigned NumCfg = 16;
  localparam int unsigned CfgIdxW = 4;
  localparam int unsigned CfgTrigEn = 0;
  localparam int unsigned CfgBaseSw = 1;
  localparam int unsigned CfgBudget = 5;
  localparam int unsigned CfgTimerPeriod = 6;
  localparam int unsigned CfgHsTimeout = 7;
  localparam int unsigned CfgStatusTimeout = 8;
  localparam int unsigned CfgRespTimeout = 9;
  localparam int unsigned CfgAttemptLimit = 10;
  localparam int unsigned CfgInject = 11;
  localparam int unsigned CfgIntEnable = 12;
  localparam int unsigned CfgRepairBase = 13;
  localparam int unsigned CfgRepairAuto = 14;
  localparam int unsigned CfgRepairWeight = 15;

  localparam int unsigned NumInts = 9;
  localparam int unsigned IntProgEnd = 0;
  localparam int unsigned IntParity = 1;
  localparam int unsigned IntStartRefused = 2;
  localparam int unsigned IntFailLog = 3;
  localparam int unsigned IntOverrun = 4;
  localparam int unsigned IntLinkError = 5;
  localparam int unsigned IntRepairFail = 6;
  localparam int unsigned IntPowerReturn = 7;
  localparam int unsigned IntChainOverflow = 8;

  localparam int unsigned NumAlarms = 4;
  localparam int unsigned AlarmProgram = 0;
  localparam int unsigned AlarmParity = 1;
  localparam int unsigned AlarmRepair = 2;
  localparam int unsigned AlarmPowerReturn = 3;

  localparam int unsigned CountW = 16;
  localparam int unsigned LinkCountW = 8;
  localparam int unsigned FailLogDepth = 16;
  localparam int unsigned ChainLogDepth = 4;

  function automatic logic [11:0] cfg_addr(input int unsigned i);
    if (i >= CfgRepairBase) return 12'h0C0 + 12'(4 * (i - CfgRepairBase));
    return 12'h00C + 12'(4 * i) + ((i == CfgIntEnable) ? 12'h048 : 12'h000);
  endfunction

  function automatic logic [31:0] cfg_mask(input int unsigned i);
    unique case (i)
      CfgTrigEn:                                      return 32'h0000_000F;
      1, 2, 3, 4:                                     return 32'hFFFF_FFC0;
      CfgBudget:                                      return 32'h0000_03FF;
      CfgTimerPeriod:                                 return 32'h00FF_FFFF;
      CfgHsTimeout, CfgStatusTimeout, CfgRespTimeout: return 32'h0000_FFFF;
      CfgAttemptLimit:                                return 32'h0000_000F;
      CfgInject:                                      return 32'h0000_0FF1;
      CfgRepairBase:                                  return 32'hFFFF_FF80;
      CfgRepairAuto:                                  return 32'h0000_000F;
      CfgRepairWeight:                                return 32'h0000_00FF;
      CfgIntEnable:                                   return 32'h0000_01FF;
      default:                                        return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [31:0] cfg_reset(input int unsigned i);
    unique case (i)
      CfgBudget:        return 32'h0000_03FF;
      CfgHsTimeout:     return 32'h0000_0100;
      CfgStatusTimeout: return 32'h0000_1000;
      CfgRespTimeout:   return 32'h0000_0200;
      CfgAttemptLimit:  return 32'h0000_0004;
      CfgRepairBase:    return RepairBaseReset & 32'hFFFF_FF80;
      CfgRepairAuto:    return 32'(RepairAutoReset);
      CfgRepairWeight:  return 32'h0000_0010;
      default:          return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [3:0] byte_parity(input logic [31:0] value);
    return {^value[31:24], ^value[23:16], ^value[15:8], ^value[7:0]};
  endfunction

  // ==========================================================================
  // APB decode
  // ==========================================================================

  // Read data and the error response are registered in the setup phase, so
  // the access phase completes with no wait state and from a flop.
  logic        setup_phase;
  logic        access_phase;
  logic        write_access;
  logic        apb_ready_q;
  logic [11:0] word_addr;

  assign setup_phase  = apb_psel && !apb_penable;
  assign access_phase = apb_psel && apb_penable;
  assign write_access = access_phase && apb_pwrite && apb_ready_q;
  assign word_addr    = {apb_paddr[11:2], 2'b00};
  assign apb_pready   = apb_ready_q;

  // No transfer is accepted while the block is in reset. An access whose setup
  // phase fell into reset is answered one cycle after the release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Parity protected registers
  // ==========================================================================

  logic [ NumCfg-1:0][31:0] cfg_q;
  logic [ NumCfg-1:0][ 3:0] cfg_parity_q;
  logic [ NumCfg-1:0]       cfg_parity_bad;
  logic [ NumCfg-1:0]       cfg_hit;
  logic                     parity_flip;
  logic [CfgIdxW-1:0]       parity_flip_reg;
  logic [        1:0]       parity_flip_byte;

  assign parity_flip      = write_access && (word_addr == AddrParityTest) && apb_pstrb[1] &&
                            apb_pwdata[8];
  assign parity_flip_reg = apb_pwdata[3:0];
  assign parity_flip_byte = apb_pwdata[5:4];

  for (genvar i = 0; i < NumCfg; i++) begin : g_cfg
    logic [31:0] value_d;
    logic [ 3:0] parity_d;
    logic        update;

    assign cfg_hit[i] = (word_addr == cfg_addr(i));

    always_comb begin
      value_d = cfg_q[i];
      update  = 1'b0;
      if ((i == CfgInject) && host_regs_inject_done_p) begin
        value_d[0] = 1'b0;
        update     = 1'b1;
      end
      if (write_access && cfg_hit[i]) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (apb_pstrb[b]) value_d[8*b+:8] = apb_pwdata[8*b+:8] & cfg_mask(i) [8*b+:8];
        end
        update = update || (apb_pstrb != '0);
      end
      parity_d = update ? byte_parity(value_d) : cfg_parity_q[i];
      if (parity_flip && (parity_flip_reg == CfgIdxW'(i)))
        parity_d[parity_flip_byte] = !parity_d[parity_flip_byte];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[i]        <= cfg_reset(i);
        cfg_parity_q[i] <= byte_parity(cfg_reset(i));
      end else begin
        if (update) cfg_q[i] <= value_d;
        cfg_parity_q[i] <= parity_d;
      end
    end

    assign cfg_parity_bad[i] = (byte_parity(cfg_q[i]) != cfg_parity_q[i]);
  end

  logic [NumCfg-1:0] parity_status_q;
  logic              parity_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_status_q <= '0;
      parity_error_q  <= 1'b0;
    end else begin
      parity_status_q <= cfg_parity_bad;
      parity_error_q  <= (cfg_parity_bad != '0);
    end
  end

  // ==========================================================================
  // Outputs to the scheduler and the ring host
  // ==========================================================================

  always_comb begin
    regs_sched_cfg.trigger_enable = cfg_q[CfgTrigEn][NumTriggers-1:0];
    for (int unsigned t = 0; t < NumTriggers; t++)
    regs_sched_cfg.program_base[t] = cfg_q[CfgBaseSw+t];
    regs_sched_cfg.budget            = cfg_q[CfgBudget][BudgetW-1:0];
    regs_sched_cfg.timer_period      = cfg_q[CfgTimerPeriod][TimerW-1:0];
    regs_sched_cfg.handshake_timeout = cfg_q[CfgHsTimeout][TimeoutW-1:0];
    regs_sched_cfg.status_timeout    = cfg_q[CfgStatusTimeout][TimeoutW-1:0];
    regs_sched_cfg.repair_base        = cfg_q[CfgRepairBase];
    regs_sched_cfg.repair_auto_enable = cfg_q[CfgRepairAuto][NumDomains-1:0];
    regs_sched_cfg.repair_weight      = cfg_q[CfgRepairWeight][WeightW-1:0];
    regs_host_cfg.attempt_limit      = cfg_q[CfgAttemptLimit][3:0];
    regs_host_cfg.response_timeout   = cfg_q[CfgRespTimeout][TimeoutW-1:0];
    regs_host_cfg.inject_arm         = cfg_q[CfgInject][0];
    regs_host_cfg.inject_op          = pkt_op_e'(cfg_q[CfgInject][7:4]);
    regs_host_cfg.inject_dst         = cfg_q[CfgInject][11:8];
  end

  logic ctrl_write;
  logic repair_req_write;
  assign ctrl_write = write_access && (word_addr == AddrCtrl) && apb_pstrb[0];
  assign repair_req_write = write_access && (word_addr == AddrRepairReq) && apb_pstrb[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sched_sw_start_p   <= 1'b0;
      regs_sched_sw_abort_p   <= 1'b0;
      regs_sched_repair_req_p <= '0;
    end else begin
      regs_sched_sw_start_p   <= ctrl_write && apb_pwdata[0];
      regs_sched_sw_abort_p   <= ctrl_write && apb_pwdata[1];
      regs_sched_repair_req_p <= repair_req_write ? apb_pwdata[NumDomains-1:0] : '0;
    end
  end

  // ==========================================================================
  // Status, verdicts and counters
  // ==========================================================================

  logic                                          start_refused_q;
  prog_result_e                                  prog_result_q;
  logic         [NumDomains-1:0][           2:0] verdict_q;
  logic         [NumDomains-1:0][    CountW-1:0] session_count_q;
  logic         [    CountW-1:0]                 overrun_count_q;
  logic         [    CountW-1:0]                 undeliverable_count_q;
  logic         [    CountW-1:0]                 axi_error_count_q;
  logic         [    CountW-1:0]                 axi_stray_count_q;
  logic         [NumDomains-1:0][LinkCountW-1:0] link_error_count_q;
  logic         [NumDomains-1:0][LinkCountW-1:0] power_fail_count_q;
  logic         [NumDomains-1:0][           2:0] repair_verdict_q;
  logic         [NumDomains-1:0][NumMemories-1:0] mem_flags_q;
  logic         [           7:0]                 group_link_error_count_q;
  logic         [    CountW-1:0]                 launch_skip_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_refused_q       <= 1'b0;
      prog_result_q         <= PROG_NONE;
      verdict_q             <= '0;
      session_count_q       <= '0;
      overrun_count_q       <= '0;
      undeliverable_count_q <= '0;
      axi_error_count_q     <= '0;
      axi_stray_count_q     <= '0;
      link_error_count_q    <= '0;
      power_fail_count_q    <= '0;
      repair_verdict_q      <= '0;
      mem_flags_q           <= '0;
      group_link_error_count_q <= '0;
      launch_skip_count_q   <= '0;
    end else begin
      if (sched_regs_repair_p) repair_verdict_q[sched_regs_repair_domain] <= sched_regs_repair_verdict;

      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (sched_regs_mem_flags_clear_p[d]) mem_flags_q[d] <= '0;
      end
      if (sched_regs_mem_flags_p) mem_flags_q[sched_regs_mem_flags_domain] <= sched_regs_mem_flags;

      if (sched_regs_start_refused_p) start_refused_q <= 1'b1;
      else if (ctrl_write && apb_pwdata[2]) start_refused_q <= 1'b0;

      if (sched_regs_prog_end_p) prog_result_q <= sched_regs_prog_result;

      if (sched_regs_verdict_p) begin
        verdict_q[sched_regs_verdict_domain] <= sched_regs_verdict;
        session_count_q[sched_regs_verdict_domain] <=
            session_count_q[sched_regs_verdict_domain] + 1'b1;
      end

      if (sched_regs_overrun_p && (overrun_count_q != '1))
        overrun_count_q <= overrun_count_q + 1'b1;
      if (host_regs_undeliverable_p && (undeliverable_count_q != '1))
        undeliverable_count_q <= undeliverable_count_q + 1'b1;
      if (sched_regs_axi_error_p && (axi_error_count_q != '1))
        axi_error_count_q <= axi_error_count_q + 1'b1;
      if (sched_regs_axi_stray_p && (axi_stray_count_q != '1))
        axi_stray_count_q <= axi_stray_count_q + 1'b1;
      if (host_regs_group_link_error_p && (group_link_error_count_q != '1))
        group_link_error_count_q <= group_link_error_count_q + 1'b1;
      if (sched_regs_launch_skip_p && (launch_skip_count_q != '1))
        launch_skip_count_q <= launch_skip_count_q + 1'b1;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (host_regs_link_error_p[d] && (link_error_count_q[d] != '1))
          link_error_count_q[d] <= link_error_count_q[d] + 1'b1;
        if (host_regs_power_fail_p[d] && (power_fail_count_q[d] != '1))
          power_fail_count_q[d] <= power_fail_count_q[d] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fail log
  // ==========================================================================

  logic                                      log_valid;
  logic                                      log_overflow;
  fail_log_entry_t                           log_head;
  logic            [ $clog2(FailLogDepth):0] log_level;
  logic                                      log_pop_p;
  logic                                      log_pop_sel_q;
  logic                                      log_taken_p;
  fail_log_entry_t                           log_entry;
  logic                                      chain_offer_p;
  logic                                      chain_kept_p;
  logic                                      chain_pop_p;
  logic                                      chain_overflow;
  logic            [        NumChains-1:0]   chain_head;
  logic            [$clog2(ChainLogDepth):0] chain_level;

  // The POP write is decoded in the setup phase, where the APB fields are
  // already stable, so the address port does not reach the log's shift
  // enables in the access cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pop_sel_q <= 1'b0;
    end else if (setup_phase || (access_phase && !apb_ready_q)) begin
      log_pop_sel_q <= apb_pwrite && (word_addr == AddrFailPop) && apb_pstrb[0] && apb_pwdata[0];
    end
  end

  assign log_pop_p = write_access && log_pop_sel_q;

  // A vector is kept only with its own entry, and the stored flag says whether
  // it was kept. A vector of a dropped entry would otherwise be shown with the
  // next flagged entry.
  assign chain_offer_p = log_taken_p && sched_regs_fail.chain;
  assign chain_pop_p   = log_pop_p && log_valid && log_head.chain;

  always_comb begin
    log_entry       = sched_regs_fail;
    log_entry.chain = chain_kept_p;
  end

  jlb_regs_faillog #(
      .Depth(FailLogDepth)
  ) u_faillog (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_log_push_p (sched_regs_fail_valid_p),
      .sched_log_entry  (log_entry),
      .regs_log_pop_p   (log_pop_p),
      .log_regs_taken_p (log_taken_p),
      .log_regs_valid   (log_valid),
      .log_regs_overflow(log_overflow),
      .log_regs_head    (log_head),
      .log_regs_level   (log_level)
  );

  jlb_regs_chainlog #(
      .Depth(ChainLogDepth)
  ) u_chainlog (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_chain_offer_p (chain_offer_p),
      .sched_chain_vector (sched_regs_chain),
      .regs_chain_pop_p   (chain_pop_p),
      .chain_regs_kept_p  (chain_kept_p),
      .chain_regs_overflow(chain_overflow),
      .chain_regs_head    (chain_head),
      .chain_regs_level   (chain_level)
  );

  // ==========================================================================
  // Interrupts and alarms
  // ==========================================================================

  logic [  NumInts-1:0] int_status_q;
  logic [  NumInts-1:0] int_set;
  logic [  NumInts-1:0] int_clear;
  logic [NumAlarms-1:0] alarm_status_q;
  logic [NumAlarms-1:0] alarm_set;
  logic [NumAlarms-1:0] alarm_clear;
  logic [  NumInts-1:0] int_clear_strobe;
  logic                 repair_failed;

  assign repair_failed = sched_regs_repair_p && ((sched_regs_repair_verdict == VERDICT_FAIL) ||
                                                 (sched_regs_repair_verdict == VERDICT_ERROR));

  assign int_set[IntProgEnd] = sched_regs_prog_end_p;
  assign int_set[IntParity] = parity_error_q;
  assign int_set[IntStartRefused] = sched_regs_start_refused_p;
  assign int_set[IntFailLog] = log_taken_p;
  assign int_set[IntOverrun] = sched_regs_overrun_p;
  assign int_set[IntLinkError] = (host_regs_link_error_p != '0) || host_regs_group_link_error_p;
  assign int_set[IntRepairFail] = repair_failed;
  assign int_set[IntPowerReturn] = (sched_regs_power_return_p != '0);
  assign int_set[IntChainOverflow] = chain_offer_p && !chain_kept_p;
  assign int_clear_strobe          = {apb_pstrb[1], {(NumInts - 1) {apb_pstrb[0]}}};
  assign int_clear                 = (write_access && (word_addr == AddrIntClear) &&
                                      (apb_pstrb[1:0] != '0)) ?
                                     (apb_pwdata[NumInts-1:0] & int_clear_strobe) : '0;
  assign alarm_set[AlarmProgram] = sched_regs_prog_alarm_p;
  assign alarm_set[AlarmParity] = parity_error_q;
  assign alarm_set[AlarmRepair] = repair_failed;
  assign alarm_set[AlarmPowerReturn] = (sched_regs_power_return_p != '0);
  assign alarm_clear               = (write_access && (word_addr == AddrAlarmClear) &&
                                      apb_pstrb[0]) ? apb_pwdata[NumAlarms-1:0] : '0;

  // A source that sets a bit in the cycle it is cleared keeps it set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q   <= '0;
      alarm_status_q <= '0;
      irq            <= 1'b0;
      fc_alarm       <= 1'b0;
    end else begin
      int_status_q   <= (int_status_q & ~int_clear) | int_set;
      alarm_status_q <= (alarm_status_q & ~alarm_clear) | alarm_set;
      irq            <= ((int_status_q & cfg_q[CfgIntEnable][NumInts-1:0]) != '0);
      fc_alarm       <= (alarm_status_q != '0);
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [31:0] read_data;
  logic        read_hit;
  logic        write_ok;
  logic        chain_word_hit;
  logic [31:0] chain_word;

  // The vector words sit on a 64-byte boundary, so bits 5:2 pick the word
  assign chain_word_hit = (word_addr[11:6] == AddrChainLog0[11:6]);
  assign chain_word     = (log_valid && log_head.chain) ? chain_head[32*word_addr[5:2]+:32] : '0;

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_ok  = 1'b0;
    unique case (word_addr)
      AddrId:            read_data = IdValue;
      AddrCtrl:          write_ok = 1'b1;
      AddrStatus: begin
        read_data[0]     = sched_regs_state.busy;
        read_data[1]     = sched_regs_state.aborting;
        read_data[2]     = sched_regs_state.fetch_ready;
        read_data[5:4]   = sched_regs_state.trigger;
        read_data[8]     = start_refused_q;
        read_data[14:12] = prog_result_q;
      end
      AddrVerdict0, AddrVerdict0 + 12'h4, AddrVerdict0 + 12'h8, AddrVerdict0 + 12'hC: begin
        read_data[2:0]   = verdict_q[word_addr[3:2]];
        read_data[31:16] = session_count_q[word_addr[3:2]];
      end
      AddrOverrun:       read_data[CountW-1:0] = overrun_count_q;
      AddrLinkErrors:    read_data = link_error_count_q;
      AddrUndeliverable: read_data[CountW-1:0] = undeliverable_count_q;
      AddrAxiErrors:     read_data = {axi_stray_count_q, axi_error_count_q};
      AddrFailLog0: begin
        read_data[31]    = log_valid;
        read_data[30]    = log_overflow;
        read_data[29]    = log_head.kind;
        read_data[28]    = log_head.chain;
        read_data[25:24] = log_head.domain;
        read_data[15:0]  = log_head.entry.window_index;
        if (!log_valid) read_data[29:0] = '0;
      end
      AddrFailLog1: begin
        read_data[15:0]  = log_valid ? log_head.entry.last_pattern : '0;
        read_data[20:16] = log_level;
      end
      AddrFailLog2:      read_data = log_valid ? log_head.entry.signature[31:0] : '0;
      AddrFailLog3:      read_data = log_valid ? log_head.entry.signature[63:32] : '0;
      AddrFailPop:       write_ok = 1'b1;
      AddrPowerFails:    read_data = power_fail_count_q;
      AddrScanEnOneCycle: read_data[NumDomains-1:0] = ScanEnOneCycle;
      AddrLaunchSkips:   read_data[CountW-1:0] = launch_skip_count_q;
      AddrRepairReq:     write_ok = 1'b1;
      AddrRepairStatus: begin
        read_data[3:0] = dom_repair_done;
        read_data[7:4] = sched_regs_repair_pending;
        read_data[19:8] = repair_verdict_q;
      end
      AddrMemFlags:      read_data = mem_flags_q;
      AddrGroupStatus: begin
        read_data[0]     = sched_regs_group_status.active;
        read_data[3:1]   = sched_regs_group_status.state;
        read_data[7:4]   = sched_regs_group_status.members;
        read_data[11:8]  = sched_regs_group_status.in_group;
        read_data[23:16] = sched_regs_group_status.tag;
      end
      AddrGroupLinkErrors: read_data[7:0] = group_link_error_count_q;
      AddrChainStatus: begin
        read_data[2:0] = chain_level;
        read_data[8]   = chain_overflow;
      end
      AddrIntStatus:     read_data[NumInts-1:0] = int_status_q;
      AddrIntClear:      write_ok = 1'b1;
      AddrAlarmStatus:   read_data[NumAlarms-1:0] = alarm_status_q;
      AddrAlarmClear:    write_ok = 1'b1;
      AddrParityTest:    write_ok = 1'b1;
      AddrParityStatus:  read_data[NumCfg-1:0] = parity_status_q;
      AddrAuthStatus: begin
        read_data[0]   = auth_regs_unlocked;
        read_data[1]   = auth_regs_lockout;
        read_data[3:2] = auth_regs_fail_count;
      end
      default: begin
        read_hit = chain_word_hit;
        if (chain_word_hit) read_data = chain_word;
        for (int unsigned i = 0; i < NumCfg; i++) begin
          if (cfg_hit[i]) begin
            read_data = cfg_q[i];
            read_hit  = 1'b1;
            write_ok  = 1'b1;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata  <= '0;
      apb_pslverr <= 1'b0;
    end else if (setup_phase || (access_phase && !apb_ready_q)) begin
      apb_prdata  <= apb_pwrite ? '0 : read_data;
      apb_pslverr <= !read_hit || (apb_pwrite && !write_ok);
    end
  end

  // Protection attributes are accepted and not checked
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

endmodule
