// ============================================================================
// jlb_sched.sv
// Test program scheduler
// ============================================================================

module jlb_sched
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [NumDomains-1:0] ScanEnOneCycle = '1
) (
    input  logic                                        clk,
    // The scheduler samples the controller reset to keep its registers on clock edges
    // verilator lint_off SYNCASYNCNET
    input  logic                                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        por_n,
    // AXI4 read manager
    output logic                                        axi_arvalid,
    input  logic                                        axi_arready,
    output logic            [    AxiIdW-1:0]            axi_arid,
    output logic            [  AxiAddrW-1:0]            axi_araddr,
    output logic            [           7:0]            axi_arlen,
    output logic            [           2:0]            axi_arsize,
    output logic            [           1:0]            axi_arburst,
    output logic                                        axi_arlock,
    output logic            [           3:0]            axi_arcache,
    output logic            [           2:0]            axi_arprot,
    output logic            [           3:0]            axi_arqos,
    input  logic                                        axi_rvalid,
    output logic                                        axi_rready,
    input  logic            [    AxiIdW-1:0]            axi_rid,
    input  logic            [  AxiDataW-1:0]            axi_rdata,
    input  logic            [           1:0]            axi_rresp,
    input  logic                                        axi_rlast,
    // request channels to the ring host
    output logic            [NumDomains-1:0]            chan_host_req_valid,
    output logic            [NumDomains-1:0]            chan_host_req_last,
    output logic            [NumDomains-1:0][RingW-1:0] chan_host_req_data,
    input  logic            [NumDomains-1:0]            host_chan_req_ready,
    input  logic            [NumDomains-1:0]            host_chan_cpl_valid,
    input  chan_cpl_t       [NumDomains-1:0]            host_chan_cpl,
    input  logic            [NumDomains-1:0]            host_sched_status_valid,
    input  status_word_t    [NumDomains-1:0]            host_sched_status,
    input  logic            [NumDomains-1:0]            host_sched_idle,
    // group channel to the ring host
    output logic                                        group_host_req_valid,
    output logic                                        group_host_req_last,
    output logic            [     RingW-1:0]            group_host_req_data,
    input  logic                                        host_group_req_ready,
    input  logic                                        host_group_cpl_valid,
    input  chan_cpl_t                                   host_group_cpl,
    input  logic                                        host_sched_group_idle,
    // endpoints and domains
    output logic            [NumDomains-1:0]            sched_ep_abort,
    input  logic            [NumDomains-1:0]            ep_sched_idle,
    input  logic            [NumDomains-1:0]            dom_pwr_on,
    input  logic            [NumDomains-1:0]            dom_repair_done,
    input  logic                                        fuse_shadow_valid,
    // triggers, synchronized
    input  logic                                        key_on,
    input  logic                                        key_off,
    input  logic                                        abort_req,
    // external access relocked
    input  logic                                        auth_sched_relock_p,
    // register block
    input  sched_cfg_t                                  regs_sched_cfg,
    input  logic                                        regs_sched_sw_start_p,
    input  logic                                        regs_sched_sw_abort_p,
    output sched_state_t                                sched_regs_state,
    output logic                                        sched_regs_start_refused_p,
    output logic                                        sched_regs_overrun_p,
    output logic                                        sched_regs_prog_end_p,
    output prog_result_e                                sched_regs_prog_result,
    output logic                                        sched_regs_prog_alarm_p,
    output logic                                        sched_regs_verdict_p,
    output logic            [   DomIdxW-1:0]            sched_regs_verdict_domain,
    output verdict_e                                    sched_regs_verdict,
    output logic                                        sched_regs_fail_valid_p,
    output fail_log_entry_t                             sched_regs_fail,
    output logic            [ NumChains-1:0]            sched_regs_chain,
    output logic                                        sched_regs_axi_error_p,
    output logic                                        sched_regs_axi_stray_p,
    input  logic            [NumDomains-1:0]            regs_sched_repair_req_p,
    output logic            [NumDomains-1:0]            sched_regs_repair_pending,
    output logic                                        sched_regs_repair_p,
    output logic            [   DomIdxW-1:0]            sched_regs_repair_domain,
    output verdict_e                                    sched_regs_repair_verdict,
    output logic                                        sched_regs_mem_flags_p,
    output logic            [   DomIdxW-1:0]            sched_regs_mem_flags_domain,
    output logic            [NumMemories-1:0]           sched_regs_mem_flags,
    output logic            [NumDomains-1:0]            sched_regs_mem_flags_clear_p,
    output logic            [NumDomains-1:0]            sched_regs_power_return_p,
    output group_status_t                               sched_regs_group_status,
    output logic                                        sched_regs_launch_skip_p,
    // fault collector
    output logic                                        fc_event_valid,
    output logic            [   DomIdxW-1:0]            fc_event_domain,
    output logic            [           2:0]            fc_event_verdict
);

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  logic            [NumRequesters-1:0]              req_fetch_valid;
  fetch_req_t      [NumRequesters-1:0]              req_fetch_req;
  logic            [NumRequesters-1:0]              fetch_req_grant_p;
  logic                                             fetch_req_beat_valid_q;
  fetch_beat_t                                      fetch_req_beat_q;
  logic                                             fetch_prog_ready_q;

  logic                                             prog_admit_start_p;
  logic            [     AxiAddrW-1:0]              prog_admit_base;
  logic                                             prog_admit_enable;
  logic                                             prog_admit_flush;
  logic                                             admit_prog_last_p;
  logic                                             admit_prog_desc_error;
  logic                                             admit_prog_idle;
  logic                                             prog_ctx_abort;
  logic            [   NumDomains-1:0]              prog_ep_abort;

  logic            [   NumDomains-1:0]              ctx_admit_idle;
  logic            [   NumDomains-1:0]              ctx_admit_weight_held;
  logic            [   NumDomains-1:0][WeightW-1:0] ctx_admit_weight;
  logic            [   NumDomains-1:0]              admit_ctx_start_p;
  desc_t                                            admit_ctx_desc;
  logic            [         TagW-1:0]              admit_ctx_tag;
  logic                                             admit_ctx_repair;
  logic                                             admit_ctx_group;
  logic                                             admit_group_start_p;
  logic                                             group_admit_idle;
  logic            [   NumDomains-1:0]              ctx_repair;
  logic            [   NumDomains-1:0]              repair_want;
  logic            [   NumDomains-1:0]              repair_wait;
  logic                                             admit_report_valid;
  logic            [      DomIdxW-1:0]              admit_report_domain;
  verdict_e                                         admit_report_verdict;
  logic                                             report_admit_ready;

  logic            [   NumDomains-1:0]              ctx_ep_abort;
  logic            [   NumDomains-1:0]              ctx_regs_fail_valid;
  fail_log_entry_t [   NumDomains-1:0]              ctx_regs_fail;
  logic            [   NumDomains-1:0][NumChains-1:0] ctx_regs_chain;
  logic            [   NumDomains-1:0]              regs_ctx_fail_ready;
  logic            [   NumDomains-1:0]              ctx_report_valid;
  verdict_e        [   NumDomains-1:0]              ctx_report_verdict;
  logic            [   NumDomains-1:0]              report_ctx_ready;
  logic            [   NumDomains-1:0]              ctx_report_repair;
  logic            [   NumDomains-1:0]              ctx_regs_flags_valid;
  logic            [   NumDomains-1:0][NumMemories-1:0] ctx_regs_flags;
  logic            [   NumDomains-1:0]              regs_ctx_flags_ready;

  // ==========================================================================
  // Scheduler reset
  // ==========================================================================

  // Every scheduler register that can reach the por_n-only read port is reset
  // through this synchronizer, so rst_n asserts on clock edges there and a
  // read selected meanwhile is issued whole. Only the report and fail log
  // registers at the end take rst_n at once, so the fault collector port is
  // quiet from the assertion on.
  // verilator lint_off SYNCASYNCNET
  logic run_rst_n;
  // verilator lint_on SYNCASYNCNET

  jlb_rst_sample u_run_rst (
      .clk        (clk),
      .rst_async_n(por_n),
      .rst_req_n  (rst_n),
      .rst_sync_n (run_rst_n)
  );

  // ==========================================================================
  // AXI read manager
  // ==========================================================================

  jlb_sched_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (run_rst_n),
      .por_n                 (por_n),
      .req_fetch_valid       (req_fetch_valid),
      .req_fetch_req         (req_fetch_req),
      .fetch_req_grant_p     (fetch_req_grant_p),
      .fetch_req_beat_valid_q(fetch_req_beat_valid_q),
      .fetch_req_beat_q      (fetch_req_beat_q),
      .fetch_prog_ready_q    (fetch_prog_ready_q),
      .fetch_regs_error_p    (sched_regs_axi_error_p),
      .fetch_regs_stray_p    (sched_regs_axi_stray_p),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (axi_arready),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_arlock            (axi_arlock),
      .axi_arcache           (axi_arcache),
      .axi_arprot            (axi_arprot),
      .axi_arqos             (axi_arqos),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .axi_rid               (axi_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (axi_rresp),
      .axi_rlast             (axi_rlast)
  );

  // ==========================================================================
  // Program control
  // ==========================================================================

  logic               report_event_q;
  logic               report_repair_q;
  logic [DomIdxW-1:0] report_domain_q;
  verdict_e           report_verdict_q;

  jlb_sched_prog u_prog (
      .clk                      (clk),
      .rst_n                    (run_rst_n),
      .key_on                   (key_on),
      .key_off                  (key_off),
      .abort_req                (abort_req),
      .regs_prog_sw_start_p     (regs_sched_sw_start_p),
      .regs_prog_sw_abort_p     (regs_sched_sw_abort_p),
      .regs_prog_trigger_enable (regs_sched_cfg.trigger_enable),
      .regs_prog_program_base   (regs_sched_cfg.program_base),
      .regs_prog_timer_period   (regs_sched_cfg.timer_period),
      .fetch_prog_ready         (fetch_prog_ready_q),
      .prog_admit_start_p       (prog_admit_start_p),
      .prog_admit_base          (prog_admit_base),
      .prog_admit_enable        (prog_admit_enable),
      .prog_admit_flush         (prog_admit_flush),
      .admit_prog_last_p        (admit_prog_last_p),
      .admit_prog_desc_error    (admit_prog_desc_error),
      .admit_prog_idle          (admit_prog_idle),
      .prog_ctx_abort           (prog_ctx_abort),
      .ctx_prog_idle            (ctx_admit_idle),
      .ctx_prog_repair          (ctx_repair),
      .prog_ep_abort            (prog_ep_abort),
      .auth_prog_relock_p       (auth_sched_relock_p),
      .ep_prog_idle             (ep_sched_idle),
      .host_prog_idle           (host_sched_idle),
      .report_prog_event_p      (report_event_q && !report_repair_q),
      .report_prog_verdict      (report_verdict_q),
      .prog_regs_state          (sched_regs_state),
      .prog_regs_start_refused_p(sched_regs_start_refused_p),
      .prog_regs_overrun_p      (sched_regs_overrun_p),
      .prog_regs_end_p          (sched_regs_prog_end_p),
      .prog_regs_result         (sched_regs_prog_result),
      .prog_regs_alarm_p        (sched_regs_prog_alarm_p)
  );

  // ==========================================================================
  // Repair requests
  // ==========================================================================

  localparam int unsigned PowerSettleCycles = 7;

  logic [NumDomains-1:0] first_cycle_q;
  logic [           2:0] power_settle_q;
  logic                  power_settled;
  logic [NumDomains-1:0] power_low_q;
  logic [NumDomains-1:0] power_return;
  logic [NumDomains-1:0] repair_raise;
  logic [NumDomains-1:0] repair_pending_q;
  logic [NumDomains-1:0] repair_again_q;
  logic [NumDomains-1:0] repair_running_q;
  logic [NumDomains-1:0] repair_ended;
  logic                  repair_keep;

  assign power_settled = (power_settle_q == 3'(PowerSettleCycles));
  assign power_return  = dom_pwr_on & power_low_q;
  assign repair_raise = (first_cycle_q & regs_sched_cfg.repair_auto_enable & ~dom_repair_done) |
                        (power_return & regs_sched_cfg.repair_auto_enable) |
                        regs_sched_repair_req_p;
  assign repair_ended = report_repair_q ? (NumDomains'(report_event_q) << report_domain_q) : '0;
  assign repair_keep  = (report_verdict_q == VERDICT_ABORT);

  // The power flags rise a few cycles after every controller reset, when the
  // cluster resets are released, so a low flag is not counted until then
  always_ff @(posedge clk or negedge run_rst_n) begin
    if (!run_rst_n) power_settle_q <= '0;
    else if (!power_settled) power_settle_q <= power_settle_q + 1'b1;
  end

  // A request raised while its own repair runs is served after that session
  always_ff @(posedge clk or negedge run_rst_n) begin
    if (!run_rst_n) begin
      first_cycle_q    <= '1;
      power_low_q      <= '0;
      repair_pending_q <= '0;
      repair_again_q   <= '0;
      repair_running_q <= '0;
    end else begin
      first_cycle_q <= '0;
      power_low_q   <= ~dom_pwr_on & {NumDomains{power_settled}};
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (repair_ended[d]) begin
          repair_pending_q[d] <= repair_keep || repair_again_q[d] || repair_raise[d];
          repair_again_q[d]   <= 1'b0;
          repair_running_q[d] <= 1'b0;
        end else begin
          if (repair_raise[d] && repair_running_q[d]) repair_again_q[d] <= 1'b1;
          else if (repair_raise[d]) repair_pending_q[d] <= 1'b1;
          if (admit_ctx_start_p[d] && admit_ctx_repair) repair_running_q[d] <= 1'b1;
        end
      end
    end
  end

  assign repair_want = repair_pending_q & ~repair_running_q &
                       {NumDomains{fuse_shadow_valid}};
  assign repair_wait = repair_pending_q | repair_raise;

  always_ff @(posedge clk or negedge run_rst_n) begin
    if (!run_rst_n) sched_regs_power_return_p <= '0;
    else sched_regs_power_return_p <= power_return;
  end

  assign sched_regs_repair_pending = repair_pending_q;

  // ==========================================================================
  // Descriptor queue and admission
  // ==========================================================================

  jlb_sched_admit #(
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_admit (
      .clk(clk),
      .rst_n(run_rst_n),
      .prog_admit_start_p(prog_admit_start_p),
      .prog_admit_base(prog_admit_base),
      .prog_admit_enable(prog_admit_enable),
      .prog_admit_flush(prog_admit_flush),
      .admit_prog_last_p(admit_prog_last_p),
      .admit_prog_desc_error(admit_prog_desc_error),
      .admit_prog_idle(admit_prog_idle),
      .admit_fetch_req_valid(req_fetch_valid[DescRequester]),
      .admit_fetch_req(req_fetch_req[DescRequester]),
      .fetch_admit_grant_p(fetch_req_grant_p[DescRequester]),
      .fetch_admit_beat_valid(fetch_req_beat_valid_q &&
                            (fetch_req_beat_q.requester == RequesterW'(DescRequester))),
      .fetch_admit_beat(fetch_req_beat_q),
      .regs_admit_budget(regs_sched_cfg.budget),
      .repair_admit_want(repair_want),
      .repair_admit_wait(repair_wait),
      .repair_admit_loaded(dom_repair_done),
      .regs_admit_repair_auto(regs_sched_cfg.repair_auto_enable),
      .regs_admit_repair_weight(regs_sched_cfg.repair_weight),
      .regs_admit_repair_base(regs_sched_cfg.repair_base),
      .prog_admit_repair_block(abort_req || sched_regs_state.aborting),
      .ctx_admit_idle(ctx_admit_idle),
      .ctx_admit_weight_held(ctx_admit_weight_held),
      .ctx_admit_weight(ctx_admit_weight),
      .ep_admit_idle(ep_sched_idle),
      .host_admit_idle(host_sched_idle),
      .dom_admit_pwr_on(dom_pwr_on),
      .group_admit_idle(group_admit_idle),
      .admit_ctx_start_p(admit_ctx_start_p),
      .admit_ctx_desc(admit_ctx_desc),
      .admit_ctx_tag(admit_ctx_tag),
      .admit_ctx_repair(admit_ctx_repair),
      .admit_ctx_group(admit_ctx_group),
      .admit_group_start_p(admit_group_start_p),
      .admit_report_valid(admit_report_valid),
      .admit_report_domain(admit_report_domain),
      .admit_report_verdict(admit_report_verdict),
      .report_admit_ready(report_admit_ready),
      .admit_regs_launch_skip_p(sched_regs_launch_skip_p)
  );

  // ==========================================================================
  // Session contexts
  // ==========================================================================

  logic [NumDomains-1:0] ctx_setup_busy;
  logic [NumDomains-1:0] ctx_start_hold;
  logic                  group_setup_busy;
  logic [  TimeoutW-1:0] status_timeout_q;

  // The status timeout is taken a cycle late to keep the register port off
  // the contexts' poll and request paths
  always_ff @(posedge clk or negedge run_rst_n) begin
    if (!run_rst_n) status_timeout_q <= '1;
    else status_timeout_q <= regs_sched_cfg.status_timeout;
  end

  // START waits while another domain still has its configuration or mask to
  // send. A running domain's seed pushes would otherwise queue behind 18-word
  // mask packets of the others and overrun the reseed slack.
  always_comb begin
    for (int unsigned other = 0; other < NumDomains; other++) begin
      ctx_start_hold[other] = |(ctx_setup_busy & ~(NumDomains'(1) << other)) ||
                              group_setup_busy;
    end
  end

  // ==========================================================================
  // Group session nets
  // ==========================================================================

  logic              [   DomIdxW-1:0]             group_lead;
  logic                                           group_lead_fetch_active;
  logic                                           group_lead_fetch_hold;
  logic                                           group_lead_seed_pop;
  logic                                           group_lead_golden_pop;
  logic              [NumDomains-1:0]             group_ctx_start_sent;
  logic                                           group_ctx_start_cpl_p;
  logic                                           group_ctx_error;
  logic              [NumDomains-1:0]             ctx_group_member;
  logic              [NumDomains-1:0]             ctx_group_go_ready;
  logic              [NumDomains-1:0][       3:0] ctx_group_seeds_used;
  logic              [NumDomains-1:0][       3:0] ctx_group_goldens_used;
  logic              [NumDomains-1:0]             ctx_group_fetch_error;
  logic              [NumDomains-1:0][       3:0] ctx_group_seed_count;
  seed_entry_t       [NumDomains-1:0]             ctx_group_seed_head;
  logic              [NumDomains-1:0][       3:0] ctx_group_golden_count;
  logic              [NumDomains-1:0][ MisrW-1:0] ctx_group_golden_head;
  logic              [NumDomains-1:0]             ctx_group_mask_ready;
  logic [NumDomains-1:0][StaticMaskWords-1:0][RingW-1:0] ctx_group_mask_words;
  logic              [NumDomains-1:0]             ctx_group_seeds_all_sent;
  logic              [NumDomains-1:0]             ctx_group_goldens_all_sent;

  for (genvar d = 0; d < NumDomains; d++) begin : g_ctx
    jlb_sched_ctx #(
        .DomainId(DomIdxW'(d))
    ) u_ctx (
        .clk(clk),
        .rst_n(run_rst_n),
        .admit_ctx_start_p(admit_ctx_start_p[d]),
        .admit_ctx_desc(admit_ctx_desc),
        .admit_ctx_tag(admit_ctx_tag),
        .admit_ctx_repair(admit_ctx_repair),
        .ctx_admit_idle(ctx_admit_idle[d]),
        .ctx_admit_weight_held(ctx_admit_weight_held[d]),
        .ctx_admit_weight(ctx_admit_weight[d]),
        .ctx_sched_repair(ctx_repair[d]),
        .prog_ctx_abort(prog_ctx_abort),
        .regs_ctx_handshake_timeout(regs_sched_cfg.handshake_timeout),
        .regs_ctx_status_timeout(status_timeout_q),
        .ctx_sched_setup_busy(ctx_setup_busy[d]),
        .sched_ctx_start_hold(ctx_start_hold[d]),
        .ctx_fetch_req_valid(req_fetch_valid[d]),
        .ctx_fetch_req(req_fetch_req[d]),
        .fetch_ctx_grant_p(fetch_req_grant_p[d]),
        .fetch_ctx_beat_valid      (fetch_req_beat_valid_q &&
                                  (fetch_req_beat_q.requester == RequesterW'(d))),
        .fetch_ctx_beat(fetch_req_beat_q),
        .ctx_host_req_valid(chan_host_req_valid[d]),
        .ctx_host_req_last(chan_host_req_last[d]),
        .ctx_host_req_data(chan_host_req_data[d]),
        .host_ctx_req_ready(host_chan_req_ready[d]),
        .host_ctx_cpl_valid(host_chan_cpl_valid[d]),
        .host_ctx_cpl(host_chan_cpl[d]),
        .host_ctx_status_valid(host_sched_status_valid[d]),
        .host_ctx_status(host_sched_status[d]),
        .host_ctx_idle(host_sched_idle[d]),
        .ctx_ep_abort(ctx_ep_abort[d]),
        .ep_ctx_idle(ep_sched_idle[d]),
        .dom_ctx_pwr_on(dom_pwr_on[d]),
        .ctx_regs_fail_valid(ctx_regs_fail_valid[d]),
        .ctx_regs_fail(ctx_regs_fail[d]),
        .ctx_regs_chain(ctx_regs_chain[d]),
        .regs_ctx_fail_ready(regs_ctx_fail_ready[d]),
        .ctx_report_valid(ctx_report_valid[d]),
        .ctx_report_verdict(ctx_report_verdict[d]),
        .ctx_report_repair(ctx_report_repair[d]),
        .report_ctx_ready(report_ctx_ready[d]),
        .ctx_regs_mem_flags_valid(ctx_regs_flags_valid[d]),
        .ctx_regs_mem_flags(ctx_regs_flags[d]),
        .regs_ctx_mem_flags_ready(regs_ctx_flags_ready[d]),
        .admit_ctx_group(admit_ctx_group),
        .group_ctx_start_sent_p(group_ctx_start_sent[d]),
        .group_ctx_start_cpl_p(group_ctx_start_cpl_p),
        .group_ctx_error(group_ctx_error),
        .group_ctx_fetch_active(group_lead_fetch_active && (group_lead == DomIdxW'(d))),
        .group_ctx_fetch_hold(group_lead_fetch_hold && (group_lead == DomIdxW'(d))),
        .group_ctx_seed_pop(group_lead_seed_pop && (group_lead == DomIdxW'(d))),
        .group_ctx_golden_pop(group_lead_golden_pop && (group_lead == DomIdxW'(d))),
        .ctx_group_member(ctx_group_member[d]),
        .ctx_group_go_ready(ctx_group_go_ready[d]),
        .ctx_group_seeds_used(ctx_group_seeds_used[d]),
        .ctx_group_goldens_used(ctx_group_goldens_used[d]),
        .ctx_group_fetch_error(ctx_group_fetch_error[d]),
        .ctx_group_seed_count(ctx_group_seed_count[d]),
        .ctx_group_seed_head(ctx_group_seed_head[d]),
        .ctx_group_golden_count(ctx_group_golden_count[d]),
        .ctx_group_golden_head(ctx_group_golden_head[d]),
        .ctx_group_mask_ready(ctx_group_mask_ready[d]),
        .ctx_group_mask_words(ctx_group_mask_words[d]),
        .ctx_group_seeds_all_sent(ctx_group_seeds_all_sent[d]),
        .ctx_group_goldens_all_sent(ctx_group_goldens_all_sent[d])
    );
  end

  // ==========================================================================
  // Group context
  // ==========================================================================

  jlb_sched_group u_group (
      .clk                         (clk),
      .rst_n                       (run_rst_n),
      .admit_group_start_p         (admit_group_start_p),
      .admit_group_desc            (admit_ctx_desc),
      .admit_group_tag             (admit_ctx_tag),
      .group_admit_idle            (group_admit_idle),
      .prog_group_abort            (prog_ctx_abort),
      .regs_group_handshake_timeout(regs_sched_cfg.handshake_timeout),
      .group_sched_setup_busy      (group_setup_busy),
      .sched_group_start_hold      (ctx_setup_busy != '0),
      .group_lead                  (group_lead),
      .group_lead_fetch_active     (group_lead_fetch_active),
      .group_lead_fetch_hold       (group_lead_fetch_hold),
      .group_lead_seed_pop         (group_lead_seed_pop),
      .group_lead_golden_pop       (group_lead_golden_pop),
      .lead_group_seed_count       (ctx_group_seed_count[group_lead]),
      .lead_group_seed_head        (ctx_group_seed_head[group_lead]),
      .lead_group_golden_count     (ctx_group_golden_count[group_lead]),
      .lead_group_golden_head      (ctx_group_golden_head[group_lead]),
      .lead_group_mask_ready       (ctx_group_mask_ready[group_lead]),
      .lead_group_mask_words       (ctx_group_mask_words[group_lead]),
      .lead_group_seeds_all_sent   (ctx_group_seeds_all_sent[group_lead]),
      .lead_group_goldens_all_sent (ctx_group_goldens_all_sent[group_lead]),
      .lead_group_fetch_error      (ctx_group_fetch_error != '0),
      .ctx_group_member            (ctx_group_member),
      .ctx_group_go_ready          (ctx_group_go_ready),
      .ctx_group_seeds_used        (ctx_group_seeds_used),
      .ctx_group_goldens_used      (ctx_group_goldens_used),
      .group_ctx_start_sent        (group_ctx_start_sent),
      .group_ctx_start_cpl_p       (group_ctx_start_cpl_p),
      .group_ctx_error             (group_ctx_error),
      .dom_group_pwr_on            (dom_pwr_on),
      .group_host_req_valid        (group_host_req_valid),
      .group_host_req_last         (group_host_req_last),
      .group_host_req_data         (group_host_req_data),
      .host_group_req_ready        (host_group_req_ready),
      .host_group_cpl_valid        (host_group_cpl_valid),
      .host_group_cpl              (host_group_cpl),
      .host_sched_group_idle       (host_sched_group_idle),
      .group_regs_status           (sched_regs_group_status)
  );

  assign sched_ep_abort = ctx_ep_abort | prog_ep_abort;

  // ==========================================================================
  // Session reports
  // ==========================================================================

  // Reports are rare and every source waits for its grant, so a fixed
  // priority cannot starve anyone.
  logic                   report_any;
  logic     [DomIdxW-1:0] report_domain;
  verdict_e               report_verdict;
  logic                   report_repair;

  always_comb begin
    report_any         = 1'b0;
    report_domain      = admit_report_domain;
    report_verdict     = admit_report_verdict;
    report_repair      = 1'b0;
    report_ctx_ready   = '0;
    report_admit_ready = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (!report_any && ctx_report_valid[d]) begin
        report_any          = 1'b1;
        report_domain       = DomIdxW'(d);
        report_verdict      = ctx_report_verdict[d];
        report_repair       = ctx_report_repair[d];
        report_ctx_ready[d] = 1'b1;
      end
    end
    if (!report_any && admit_report_valid) begin
      report_any         = 1'b1;
      report_admit_ready = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_event_q   <= 1'b0;
      report_repair_q  <= 1'b0;
      report_domain_q  <= '0;
      report_verdict_q <= VERDICT_NONE;
    end else begin
      report_event_q <= report_any;
      if (report_any) begin
        report_domain_q  <= report_domain;
        report_verdict_q <= report_verdict;
        report_repair_q  <= report_repair;
      end
    end
  end

  assign sched_regs_repair_p       = report_event_q && report_repair_q;
  assign sched_regs_repair_domain  = report_domain_q;
  assign sched_regs_repair_verdict = report_verdict_q;

  // ==========================================================================
  // Memory fail flags
  // ==========================================================================

  // Each context holds its flags until granted, one domain per cycle
  logic                   flags_any;
  logic [    DomIdxW-1:0] flags_domain;
  logic [NumMemories-1:0] flags_value;

  always_comb begin
    flags_any            = 1'b0;
    flags_domain         = '0;
    flags_value          = ctx_regs_flags[0];
    regs_ctx_flags_ready = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (!flags_any && ctx_regs_flags_valid[d]) begin
        flags_any               = 1'b1;
        flags_domain            = DomIdxW'(d);
        flags_value             = ctx_regs_flags[d];
        regs_ctx_flags_ready[d] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_mem_flags_p      <= 1'b0;
      sched_regs_mem_flags_domain <= '0;
      sched_regs_mem_flags        <= '0;
    end else begin
      sched_regs_mem_flags_p <= flags_any;
      if (flags_any) begin
        sched_regs_mem_flags_domain <= flags_domain;
        sched_regs_mem_flags        <= flags_value;
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      sched_regs_mem_flags_clear_p[d] = admit_ctx_start_p[d] && !admit_ctx_repair &&
                                        (admit_ctx_desc.word0.kind == DESC_MEMORY);
    end
  end

  assign fc_event_valid            = report_event_q;
  assign fc_event_domain           = report_domain_q;
  assign fc_event_verdict          = report_verdict_q;
  assign sched_regs_verdict_p      = report_event_q;
  assign sched_regs_verdict_domain = report_domain_q;
  assign sched_regs_verdict        = report_verdict_q;

  // ==========================================================================
  // Fail log
  // ==========================================================================

  logic                fail_any;
  fail_log_entry_t     fail_entry;
  logic [DomIdxW-1:0]  fail_domain;
  logic [DomIdxW-1:0]  fail_domain_q;

  always_comb begin
    fail_any            = 1'b0;
    fail_entry          = ctx_regs_fail[0];
    fail_domain         = '0;
    regs_ctx_fail_ready = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (!fail_any && ctx_regs_fail_valid[d]) begin
        fail_any               = 1'b1;
        fail_entry             = ctx_regs_fail[d];
        fail_domain            = DomIdxW'(d);
        regs_ctx_fail_ready[d] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_fail_valid_p <= 1'b0;
      fail_domain_q           <= '0;
    end else begin
      sched_regs_fail_valid_p <= fail_any;
      if (fail_any) fail_domain_q <= fail_domain;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_any) sched_regs_fail <= fail_entry;
  end

  // The vector is selected behind the registered domain rather than
  // registered whole. A context holds it from its grant until its next drain
  // starts, which is long after the cycle of the push.
  assign sched_regs_chain = ctx_regs_chain[fail_domain_q];

endmodule
