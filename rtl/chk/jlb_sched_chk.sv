// ============================================================================
// jlb_sched_chk.sv
// Scheduler assertions, bound to jlb_sched
// ============================================================================

module jlb_sched_chk
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter int unsigned           PendingW       = $clog2(MaxOutstanding * (2 ** BeatsW) + 1),
    parameter logic [NumDomains-1:0] ScanEnOneCycle = '1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       por_n,
    input logic                                       axi_arvalid,
    input logic                                       axi_arready,
    input logic         [    AxiIdW-1:0]              axi_arid,
    input logic         [  AxiAddrW-1:0]              axi_araddr,
    input logic         [           7:0]              axi_arlen,
    input logic         [           2:0]              axi_arsize,
    input logic         [           1:0]              axi_arburst,
    input logic                                       axi_rvalid,
    input logic                                       axi_rready,
    input logic                                       axi_rlast,
    input logic         [PendingW-1:0]                fetch_pending_beats,
    input logic         [NumRequesters-1:0]           req_fetch_valid,
    input logic                                       admit_prog_last_p,
    input logic         [NumDomains-1:0]              chan_host_req_valid,
    input logic         [NumDomains-1:0]              chan_host_req_last,
    input logic         [NumDomains-1:0][  RingW-1:0] chan_host_req_data,
    input logic         [NumDomains-1:0]              host_chan_req_ready,
    input logic         [NumDomains-1:0]              host_sched_status_valid,
    input status_word_t [NumDomains-1:0]              host_sched_status,
    input logic         [NumDomains-1:0]              sched_ep_abort,
    input logic         [NumDomains-1:0]              host_sched_idle,
    input logic         [NumDomains-1:0]              ep_sched_idle,
    input logic                                       fc_event_valid,
    input logic         [   DomIdxW-1:0]              fc_event_domain,
    input logic         [           2:0]              fc_event_verdict,
    input logic                                       sched_regs_prog_end_p,
    input sched_cfg_t                                 regs_sched_cfg,
    input logic         [NumDomains-1:0]              admit_ctx_start_p,
    input desc_t                                      admit_ctx_desc,
    input logic         [      TagW-1:0]              admit_ctx_tag,
    input logic         [NumDomains-1:0]              ctx_admit_weight_held,
    input logic         [NumDomains-1:0][WeightW-1:0] ctx_admit_weight,
    input logic                                       report_admit_ready,
    input logic         [NumDomains-1:0]              ctx_setup_busy,
    input logic         [NumDomains-1:0]              ctx_admit_idle,
    input logic         [NumDomains-1:0]              dom_pwr_on,
    input logic                                       prog_admit_start_p,
    input logic                                       prog_admit_enable,
    input logic                                       prog_admit_flush,
    input logic                                       fetch_req_beat_valid_q,
    input fetch_beat_t                                fetch_req_beat_q,
    input logic                                       admit_report_valid,
    input logic         [   DomIdxW-1:0]              admit_report_domain,
    input sched_state_t                               sched_regs_state,
    input logic                                       sched_regs_start_refused_p,
    input logic                                       sched_regs_axi_error_p,
    input logic                                       prog_keyon_abort,
    input logic                                       admit_head_valid,
    input logic                                       admit_head_error,
    input logic                                       admit_head_invalid,
    input logic                                       admit_head_too_heavy,
    input logic                                       admit_head_unpowered,
    input logic                                       admit_head_fits,
    input logic                                       admit_ctx_repair,
    input logic                                       admit_head_repair_wait,
    input logic                                       admit_head_unrepaired,
    input logic         [NumDomains-1:0]              dom_repair_done,
    input logic                                       fuse_shadow_valid,
    input logic         [NumDomains-1:0]              regs_sched_repair_req_p,
    input logic         [NumDomains-1:0]              sched_regs_repair_pending,
    input logic         [NumDomains-1:0]              sched_regs_power_return_p,
    input logic                                       admit_ctx_group,
    input logic                                       admit_head_group,
    input logic                                       admit_head_lone,
    input logic                                       group_host_req_valid,
    input logic                                       group_host_req_last,
    input logic         [     RingW-1:0]              group_host_req_data,
    input logic                                       host_group_req_ready,
    input logic                                       host_group_cpl_valid,
    input chan_cpl_t                                  host_group_cpl,
    input group_status_t                              sched_regs_group_status,
    input logic                                       group_ctx_start_cpl_p,
    input logic                                       group_ctx_error,
    input logic         [NumDomains-1:0]              ctx_group_go_ready,
    input logic         [NumDomains-1:0]              ctx_group_fetch_error,
    input verdict_e                                   admit_report_verdict,
    input logic                                       sched_regs_launch_skip_p,
    input logic         [NumDomains-1:0]              host_chan_cpl_valid,
    input chan_cpl_t    [NumDomains-1:0]              host_chan_cpl,
    input logic                                       sched_regs_fail_valid_p,
    input fail_log_entry_t                            sched_regs_fail,
    input logic         [ NumChains-1:0]              sched_regs_chain,
    input logic         [NumRequesters-1:0]           fetch_req_grant_p,
    input fetch_req_t   [NumRequesters-1:0]           req_fetch_req,
    input logic         [NumDomains-1:0]              ctx_session_error,
    input logic                                       abort_req,
    input logic                                       regs_sched_sw_abort_p,
    input logic         [NumDomains-1:0]              ctx_repair,
    input logic                                       prog_program_idle,
    input logic         [NumDomains-1:0]              prog_idle_abort
);

  localparam int unsigned SumW = BudgetW + 1;
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned ShadowW = 12;

  // ==========================================================================
  // Power budget
  // ==========================================================================

  logic [SumW-1:0] weight_held_sum;
  logic            budget_lowered_q;

  always_comb begin
    weight_held_sum = '0;
    for (int unsigned d = 0; d < NumDomains; d++)
    if (ctx_admit_weight_held[d]) weight_held_sum = weight_held_sum + SumW'(ctx_admit_weight[d]);
  end

  // A repair is admitted with REPAIR_WEIGHT of the decision cycle
  logic [WeightW-1:0] repair_weight_q;
  logic [   SumW-1:0] admitted_weight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) repair_weight_q <= '0;
    else repair_weight_q <= regs_sched_cfg.repair_weight;
  end

  // A group holds the descriptor weight once per member
  assign admitted_weight = admit_ctx_repair ? SumW'(repair_weight_q) :
                           admit_ctx_group ? SumW'(admit_ctx_desc.word0.weight) *
                                             SumW'($countones(admit_ctx_desc.word0.members)) :
                                             SumW'(admit_ctx_desc.word0.weight);

  // A budget lowered by software never preempts a session, so the standing
  // check is suspended from the cycle of the lowering until the held weight
  // has drained to zero. A session shows as held only in the cycle after its
  // start pulse, so the suspension is kept through a start pulse and a
  // lowering wins over an empty sum.
  logic [BudgetW-1:0] budget_q;
  logic               budget_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) budget_q <= '1;
    else budget_q <= regs_sched_cfg.budget;
  end

  assign budget_drop = (regs_sched_cfg.budget < budget_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) budget_lowered_q <= 1'b0;
    else if (budget_drop) budget_lowered_q <= 1'b1;
    else if ((weight_held_sum == '0) && (admit_ctx_start_p == '0)) budget_lowered_q <= 1'b0;
  end

  // The start pulse follows the decision by a cycle, and BUDGET may have been
  // written in between, so the budget is taken from the decision cycle
  a_admit_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    (admit_ctx_start_p != '0) |->
      ((weight_held_sum + SumW'(admitted_weight)) <= SumW'(budget_q)));

  a_held_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n || budget_lowered_q || budget_drop)
    weight_held_sum <= SumW'(regs_sched_cfg.budget));

  a_one_admission :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(admit_ctx_start_p) ||
    (admit_ctx_group && !admit_ctx_repair &&
     (admit_ctx_start_p == admit_ctx_desc.word0.members)));

  // ==========================================================================
  // Requests and pulses in reset
  // ==========================================================================

  // Checked in reset too, because a request or pulse flop that leaves reset
  // high is cleared a cycle later and no port would show it
  a_fetch_req_reset :
  assert property (@(posedge clk) !rst_n |-> (req_fetch_valid == '0));

  a_admit_pulses_reset :
  assert property (@(posedge clk) !rst_n |-> ((admit_ctx_start_p == '0) && !admit_prog_last_p));

  // ==========================================================================
  // AXI read address channel
  // ==========================================================================

  // The address channel keeps its rules through rst_n, which must neither
  // withdraw nor change an address that the memory has not taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!por_n)
    (axi_arvalid && !axi_arready) |=> axi_arvalid);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!por_n)
    (axi_arvalid && !axi_arready) |=>
      ($stable(axi_araddr) && $stable(axi_arlen) && $stable(axi_arid) &&
       $stable(axi_arsize) && $stable(axi_arburst)));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> (axi_arlen <= 8'd15));

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> ((13'(axi_araddr[11:0]) + {2'b0, axi_arlen, 3'b0} + 13'd8) <= 13'd4096));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> ((axi_arid == '0) && (axi_arsize == 3'd3) && (axi_arburst == 2'b01)));

  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else
      outstanding_q <= outstanding_q + OutstandingW'(axi_arvalid && axi_arready) -
                       OutstandingW'((outstanding_q != '0) && axi_rvalid && axi_rready && axi_rlast);
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutstandingW'(16));

  // ==========================================================================
  // Read beats owed across rst_n
  // ==========================================================================

  logic               ar_fire;
  logic               r_fire;
  logic [ShadowW-1:0] shadow_beats_q;
  logic               draining_q;
  logic               held_read_q;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      shadow_beats_q <= '0;
    end else begin
      shadow_beats_q <= shadow_beats_q
                      + (ar_fire ? ShadowW'(axi_arlen) + ShadowW'(1) : '0)
                      - ShadowW'(r_fire && (shadow_beats_q != '0));
    end
  end

  // Draining runs from the scheduler reset until the count is zero with no
  // address shown. The one address that may be shown meanwhile is the one
  // held across the assertion of that reset.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      draining_q  <= 1'b0;
      held_read_q <= 1'b0;
    end else begin
      if (!rst_n) draining_q <= 1'b1;
      else if ((shadow_beats_q == '0) && !axi_arvalid) draining_q <= 1'b0;

      if (ar_fire || !axi_arvalid) held_read_q <= 1'b0;
      else if (!rst_n && !draining_q) held_read_q <= 1'b1;
    end
  end

  a_pending_count :
  assert property (@(posedge clk) disable iff (!por_n)
    ShadowW'(fetch_pending_beats) == shadow_beats_q);

  a_no_read_while_draining :
  assert property (@(posedge clk) disable iff (!por_n)
    (draining_q && ar_fire) |-> held_read_q);

  a_no_address_while_draining :
  assert property (@(posedge clk) disable iff (!por_n)
    (draining_q && axi_arvalid) |-> held_read_q);

  a_rready_while_owed :
  assert property (@(posedge clk) disable iff (!por_n)
    (shadow_beats_q != '0) |-> axi_rready);

  // ==========================================================================
  // Abort lines
  // ==========================================================================

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    a_abort_until_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        sched_ep_abort[d]
    ) |-> $past(
        host_sched_idle[d] && ep_sched_idle[d]
    ));
  end

  // ==========================================================================
  // Status polls
  // ==========================================================================

  // A poll is due only after STATUS_TIMEOUT cycles without a tagged status
  // word. Every word with the session tag that arrives after START was sent
  // counts here, and for a member that is the group START. The context may
  // take such a word later, at the START completion, but it must never let
  // one go, or the credits it reports are lost until the poll.
  chan_cmd_t group_start_cmd;
  logic      group_first_q;
  logic      group_waiting_q;
  logic      group_start_shown;

  assign group_start_cmd   = chan_cmd_t'(group_host_req_data);
  assign group_start_shown = group_host_req_valid && group_first_q && !group_waiting_q &&
                             (group_start_cmd.op == OP_WRITE) && (group_start_cmd.addr == EpCtrl);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_first_q   <= 1'b1;
      group_waiting_q <= 1'b0;
    end else begin
      if (group_host_req_valid && host_group_req_ready) group_first_q <= group_host_req_last;
      group_waiting_q <= group_host_req_valid && !host_group_req_ready;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_poll
    logic                     first_beat_q;
    logic                     waiting_q;
    logic                     start_sent_q;
    logic      [    TagW-1:0] tag_q;
    logic      [TimeoutW-1:0] quiet_q;
    chan_cmd_t                cmd;
    logic                     beat_taken;
    logic                     cmd_shown;
    logic                     word_tagged;
    logic                     unused_cmd;

    assign cmd = chan_cmd_t'(chan_host_req_data[d]);
    assign unused_cmd = ^{cmd.dst, cmd.reserved, cmd.len};
    assign beat_taken = chan_host_req_valid[d] && host_chan_req_ready[d];
    assign cmd_shown = chan_host_req_valid[d] && first_beat_q && !waiting_q;
    assign word_tagged = host_sched_status_valid[d] && start_sent_q &&
        (host_sched_status[d].tag == tag_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_beat_q <= 1'b1;
        waiting_q    <= 1'b0;
      end else begin
        if (beat_taken) first_beat_q <= chan_host_req_last[d];
        waiting_q <= chan_host_req_valid[d] && !host_chan_req_ready[d];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_sent_q <= 1'b0;
        tag_q        <= '0;
      end else if (admit_ctx_start_p[d]) begin
        start_sent_q <= 1'b0;
        tag_q        <= admit_ctx_tag;
      end else if ((cmd_shown && (cmd.op == OP_WRITE) && (cmd.addr == EpCtrl)) ||
                   (group_start_shown && group_start_cmd.dst[d])) begin
        start_sent_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) quiet_q <= '0;
      else if (word_tagged) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
    end

    // The quiet flag is registered here rather than taken with $past, because
    // one of the simulators evaluates $past wrongly inside this generate loop
    logic quiet_enough_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) quiet_enough_q <= 1'b0;
      else quiet_enough_q <= (quiet_q >= regs_sched_cfg.status_timeout);
    end

    a_poll_after_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_shown && (cmd.op == OP_READ) && (cmd.addr == EpStatus)) |-> quiet_enough_q);

    // START never overtakes the mask write of another domain
    a_start_after_setup :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_shown && (cmd.op == OP_WRITE) && (cmd.addr == EpCtrl)) |->
        ($past(
        ctx_setup_busy & ~(NumDomains'(1) << d)
    ) == '0));
  end

  // ==========================================================================
  // Session reports
  // ==========================================================================

  logic [NumDomains-1:0] open_q;
  logic [NumDomains-1:0] aborted_q;
  logic                  skip_event_q;
  logic                  event_session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skip_event_q <= 1'b0;
    else skip_event_q <= report_admit_ready;
  end

  assign event_session = fc_event_valid && !skip_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      aborted_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (event_session && (fc_event_domain == DomIdxW'(d))) begin
          open_q[d]    <= 1'b0;
          aborted_q[d] <= 1'b0;
        end else if (admit_ctx_start_p[d]) begin
          open_q[d]    <= 1'b1;
          aborted_q[d] <= 1'b0;
        end else if (open_q[d] && sched_ep_abort[d]) begin
          aborted_q[d] <= 1'b1;
        end
      end
    end
  end

  a_admit_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) (admit_ctx_start_p & open_q) == '0);

  a_event_for_open_session :
  assert property (@(posedge clk) disable iff (!rst_n) event_session |-> open_q[fc_event_domain]);

  a_no_pass_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    (event_session && aborted_q[fc_event_domain]) |->
      (fc_event_verdict != 3'(VERDICT_PASS)));

  // Repair sessions run beside programs and may outlast them
  logic [NumDomains-1:0] repair_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_open_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (event_session && (fc_event_domain == DomIdxW'(d))) repair_open_q[d] <= 1'b0;
        else if (admit_ctx_start_p[d]) repair_open_q[d] <= admit_ctx_repair;
      end
    end
  end

  a_all_reported_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_prog_end_p |-> ((open_q & ~repair_open_q) == '0));

  // ==========================================================================
  // Formal properties in simulation
  // ==========================================================================

  // Admission against the held weight and the budget of the decision cycle
  a_admit_budget_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) (admit_ctx_start_p != '0) |-> (($past(
      weight_held_sum
  ) + SumW'(admitted_weight)) <= SumW'($past(
      regs_sched_cfg.budget
  ))));

  // The contexts hold the weight from the cycle after the start pulse and are
  // never idle while they hold it
  for (genvar d = 0; d < NumDomains; d++) begin : g_held
    a_held_after_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctx_start_p[d] |=> ctx_admit_weight_held[d]);

    a_start_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctx_start_p[d] |-> ctx_admit_idle[d]);
  end

  a_held_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_admit_weight_held & ctx_admit_idle) == '0);

  // Descriptors of the running program in fetch order
  typedef struct packed {
    logic                  error;
    logic                  invalid;
    logic                  memory;
    logic [DomIdxW-1:0]    domain;
    logic [WeightW-1:0]    weight;
    logic [NumDomains-1:0] domains;
    logic                  group;
    logic [SumW-1:0]       total;
    logic                  logic_kind;
    logic                  launch_shift;
    logic                  chain_capture;
    logic                  settle_zero;
    logic                  launch_bad;
  } program_desc_t;

  logic                desc_beat;
  logic          [2:0] desc_beat_index_q;
  desc_word0_t         desc_word0_q;
  logic                desc_window_zero_q;
  logic                desc_error_q;
  program_desc_t       desc_new;
  program_desc_t       program_q          [2];
  logic          [1:0] program_count_q;
  logic                program_rd_q;
  logic                program_wr_q;
  program_desc_t       program_head;
  logic                program_push;
  logic                program_pop;
  logic                report_prev_q;
  logic                desc_skipped;

  assign desc_beat = fetch_req_beat_valid_q &&
                     (fetch_req_beat_q.requester == RequesterW'(DescRequester));
  assign program_push = desc_beat && fetch_req_beat_q.last && prog_admit_enable &&
                        !prog_admit_flush;
  assign desc_skipped = admit_report_valid && !report_prev_q;
  assign program_pop = ((admit_ctx_start_p != '0) && !admit_ctx_repair) || desc_skipped;
  assign program_head = program_q[program_rd_q];

  desc_mem_word0_t desc_mem_word0;

  assign desc_mem_word0 = desc_mem_word0_t'(desc_word0_q);

  // Kinds 2 and 3 are skipped like invalid descriptors
  always_comb begin
    desc_new.error  = desc_error_q || fetch_req_beat_q.error;
    desc_new.memory = (desc_word0_q.kind == DESC_MEMORY);
    unique case (desc_word0_q.kind)
      DESC_LOGIC:
      desc_new.invalid = desc_window_zero_q || (desc_word0_q.pattern_count == '0) ||
                         (desc_word0_q.reseed_interval == '0);
      DESC_MEMORY:
      desc_new.invalid = (desc_mem_word0.mem_enable == '0) || (desc_mem_word0.bg_enable == '0);
      default: desc_new.invalid = 1'b1;
    endcase
    desc_new.domain = desc_word0_q.domain;
    desc_new.weight = desc_word0_q.weight;
    desc_new.group = ($countones(desc_word0_q.members) >= 2);
    desc_new.domains = (desc_word0_q.members != '0) ? desc_word0_q.members :
                                                       (NumDomains'(1) << desc_word0_q.domain);
    desc_new.total = SumW'(desc_word0_q.weight) * SumW'($countones(desc_new.domains));
    desc_new.logic_kind = (desc_word0_q.kind == DESC_LOGIC);
    desc_new.launch_shift = desc_word0_q.launch_shift;
    desc_new.chain_capture = desc_word0_q.chain_capture;
    desc_new.settle_zero = (desc_word0_q.settle == '0);
    desc_new.launch_bad = desc_new.logic_kind ?
        ((desc_new.launch_shift || desc_new.settle_zero) &&
         ((desc_new.domains & ~ScanEnOneCycle) != '0)) :
        (desc_new.memory && (desc_new.launch_shift || desc_new.chain_capture));
  end

  function automatic logic [DomIdxW-1:0] lowest_domain(input logic [NumDomains-1:0] domains);
    for (int d = NumDomains - 1; d >= 0; d--) if (domains[d]) lowest_domain = DomIdxW'(d);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_beat_index_q  <= '0;
      desc_word0_q       <= '0;
      desc_window_zero_q <= 1'b0;
      desc_error_q       <= 1'b0;
    end else if (desc_beat) begin
      desc_beat_index_q <= fetch_req_beat_q.last ? '0 : desc_beat_index_q + 1'b1;
      desc_error_q <= (desc_beat_index_q == '0) ? fetch_req_beat_q.error :
                      (desc_error_q || fetch_req_beat_q.error);
      if (desc_beat_index_q == 3'd0) desc_word0_q <= desc_word0_t'(fetch_req_beat_q.data);
      if (desc_beat_index_q == 3'd1)
        desc_window_zero_q <= (fetch_req_beat_q.data[WindowW-1:0] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (program_push) program_q[program_wr_q] <= desc_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_count_q <= '0;
      program_rd_q    <= 1'b0;
      program_wr_q    <= 1'b0;
      report_prev_q   <= 1'b0;
    end else begin
      report_prev_q <= admit_report_valid;
      if (prog_admit_start_p || prog_admit_flush) begin
        program_count_q <= '0;
        program_rd_q    <= 1'b0;
        program_wr_q    <= 1'b0;
      end else begin
        if (program_push) program_wr_q <= !program_wr_q;
        if (program_pop) program_rd_q <= !program_rd_q;
        program_count_q <= program_count_q + 2'(program_push) - 2'(program_pop);
      end
    end
  end

  a_admit_in_program_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((admit_ctx_start_p != '0) && !admit_ctx_repair) |->
      ((program_count_q != '0) && !program_head.error &&
       (admit_ctx_start_p == program_head.domains) && (admit_ctx_group == program_head.group) &&
       (admit_ctx_desc.word0.weight == program_head.weight)));

  a_skip_in_program_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_skipped |-> ((program_count_q != '0) &&
                      (admit_report_domain == lowest_domain(program_head.domains))));

  // ==========================================================================
  // Launch rule
  // ==========================================================================

  logic admit_program;
  logic admit_one_cycle;

  assign admit_program = (admit_ctx_start_p != '0) && !admit_ctx_repair;
  assign admit_one_cycle = admit_ctx_desc.word0.launch_shift ||
                           (admit_ctx_desc.word0.settle == '0);

  a_admit_launch_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_program && (admit_ctx_desc.word0.kind == DESC_LOGIC) && admit_one_cycle |->
      ((admit_ctx_start_p & ~ScanEnOneCycle) == '0))
  else $error("LOGIC descriptor admitted against the launch rule");

  a_admit_memory_launch_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_program && (admit_ctx_desc.word0.kind == DESC_MEMORY) |->
      !admit_ctx_desc.word0.launch_shift && !admit_ctx_desc.word0.chain_capture)
  else $error("MEMORY descriptor admitted with the launch or chain capture bit set");

  a_launch_skip_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.launch_bad |-> (admit_report_verdict == VERDICT_ERROR))
  else $error("descriptor that breaks the launch rule not skipped with ERROR");

  // One pulse per skipped descriptor, in the cycle of its first report
  a_launch_skip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_launch_skip_p == (desc_skipped && (program_count_q != '0) &&
                                 program_head.launch_bad))
  else $error("launch skip pulse differs from the skipped descriptor");

  c_launch_skip_los :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.logic_kind && !program_head.group && program_head.launch_bad &&
    program_head.launch_shift);
  c_launch_skip_settle_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.logic_kind && !program_head.group && program_head.launch_bad &&
    !program_head.launch_shift && program_head.settle_zero);
  c_launch_skip_group_member :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.logic_kind && program_head.group && program_head.launch_bad &&
    ($countones(program_head.domains & ~ScanEnOneCycle) == 1));
  c_launch_skip_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.memory && program_head.launch_bad && program_head.launch_shift);
  c_chain_skip_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_skipped && program_head.memory && program_head.launch_bad &&
    !program_head.launch_shift && program_head.chain_capture);

  // Repair requests raised or pending, which hold a MEMORY head of their domain
  // A low power flag counts from the eighth cycle after the reset release
  logic                  first_cycle_q;
  logic [           3:0] since_reset_q;
  logic [NumDomains-1:0] power_low_q;
  logic [NumDomains-1:0] power_return_q;
  logic [NumDomains-1:0] repair_raised;
  logic [NumDomains-1:0] repair_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
      since_reset_q  <= 4'd1;
      power_low_q    <= '0;
      power_return_q <= '0;
    end else begin
      first_cycle_q <= 1'b0;
      if (since_reset_q != '1) since_reset_q <= since_reset_q + 1'b1;
      power_low_q    <= (since_reset_q >= 4'd8) ? ~dom_pwr_on : '0;
      power_return_q <= dom_pwr_on & power_low_q;
    end
  end

  // A power return is reported exactly when a counted low flag rises
  a_power_return_after_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_power_return_p == power_return_q);

  assign repair_raised = (first_cycle_q ? (regs_sched_cfg.repair_auto_enable & ~dom_repair_done) :
                                          '0) |
                         (dom_pwr_on & power_low_q & regs_sched_cfg.repair_auto_enable) |
                         regs_sched_repair_req_p;
  assign repair_held = sched_regs_repair_pending | repair_raised;

  // A head that fits under a steady budget is admitted within five cycles. A
  // MEMORY head also needs its domain repaired, or automatic repair off, and
  // no repair request of its domain.
  logic               head_ready;
  logic               head_memory_ready;
  logic [        2:0] head_wait_q;
  logic [BudgetW-1:0] budget_prev_q;
  logic [   SumW-1:0] held_with_head;

  // A group needs every member ready, no repair request of any member and no
  // group session running
  logic [NumDomains-1:0] head_domains;

  assign head_domains = program_head.domains;
  assign held_with_head = weight_held_sum + program_head.total;
  assign head_memory_ready = ((head_domains & repair_held) == '0) &&
                             ((head_domains & ~dom_repair_done &
                               regs_sched_cfg.repair_auto_enable) == '0);
  assign head_ready = prog_admit_enable && !prog_admit_flush && (program_count_q != '0) &&
                      !program_head.error && !program_head.invalid &&
                      ($countones(head_domains) != 1 || !program_head.group) &&
                      (program_head.group || (program_head.domains ==
                                              (NumDomains'(1) << program_head.domain))) &&
                      (!program_head.memory || head_memory_ready) &&
                      (!program_head.group || ((head_domains & repair_held) == '0)) &&
                      (!program_head.group || !sched_regs_group_status.active) &&
                      ((head_domains & ~(dom_pwr_on & ctx_admit_idle & ep_sched_idle &
                                         host_sched_idle)) == '0) &&
                      (held_with_head <= SumW'(regs_sched_cfg.budget));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q   <= '0;
      budget_prev_q <= '0;
    end else begin
      budget_prev_q <= regs_sched_cfg.budget;
      if (!head_ready || admit_report_valid || program_pop || (admit_ctx_start_p != '0) ||
          (regs_sched_cfg.budget != budget_prev_q))
        head_wait_q <= '0;
      else if (head_wait_q != '1) head_wait_q <= head_wait_q + 1'b1;
    end
  end

  a_admit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_q < 3'd5);

  // Every context request has a length that the endpoint serves, and its last
  // flag falls on the beat that the length predicts, as the host frames it
  logic      [NumDomains-1:0]           req_fire;
  logic      [NumDomains-1:0]           req_open_q;
  logic      [NumDomains-1:0][LenW-1:0] req_left_q;
  chan_cmd_t [NumDomains-1:0]           req_cmd;

  assign req_fire = chan_host_req_valid & host_chan_req_ready;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) req_cmd[d] = chan_cmd_t'(chan_host_req_data[d]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open_q <= '0;
      req_left_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        if (req_fire[d] && !req_open_q[d]) begin
          req_open_q[d] <= (req_cmd[d].op == OP_WRITE) && (req_cmd[d].len != '0);
          req_left_q[d] <= (req_cmd[d].op == OP_WRITE) ? req_cmd[d].len : '0;
        end else if (req_fire[d]) begin
          req_open_q[d] <= (req_left_q[d] != LenW'(1));
          req_left_q[d] <= req_left_q[d] - 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_req_len
    a_req_served :
    assert property (@(posedge clk) disable iff (!rst_n) req_fire[d] && !req_open_q[d] |->
        (req_cmd[d].op == OP_WRITE && req_cmd[d].len != '0 &&
         req_cmd[d].len <= LenW'(MaxPayload) && chan_host_req_last[d] == 1'b0) ||
        (req_cmd[d].op == OP_READ && req_cmd[d].len != '0 &&
         req_cmd[d].len <= LenW'(MaxReadLen) && chan_host_req_last[d] == 1'b1));

    a_req_last :
    assert property (@(posedge clk) disable iff (!rst_n) req_fire[d] && req_open_q[d] |->
        chan_host_req_last[d] == (req_left_q[d] == LenW'(1)));
  end

  // ==========================================================================
  // Repair sessions
  // ==========================================================================

  // The checker folds the CRC of each repair entry from the read beats itself
  function automatic logic [31:0] crc32_bits(input logic [31:0] crc, input logic [63:0] data,
                                             input int unsigned bits);
    logic [31:0] next;
    next = crc;
    for (int unsigned i = 0; i < bits; i++) begin
      next = (next[0] ^ data[i]) ? ((next >> 1) ^ Crc32Poly) : (next >> 1);
    end
    return next;
  endfunction

  localparam int unsigned EntryBeats = RepairEntryBytes / (AxiDataW / 8);

  logic [NumDomains-1:0] entry_mismatch;

  for (genvar d = 0; d < NumDomains; d++) begin : g_repair
    logic                     entry_beat;
    logic [              4:0] entry_beats_q;
    logic [             31:0] entry_crc_q;
    logic [             31:0] entry_stored_q;
    logic [RepairLenFieldW-1:0] entry_len_q;
    logic                     entry_error_q;
    logic                     entry_good_q;
    logic                     entry_done;
    logic [             31:0] entry_crc_next;

    assign entry_beat = fetch_req_beat_valid_q && repair_open_q[d] &&
                        (fetch_req_beat_q.requester == RequesterW'(d)) &&
                        (entry_beats_q != 5'(EntryBeats));
    assign entry_crc_next = (entry_beats_q == '0) ?
                            crc32_bits(Crc32Init, fetch_req_beat_q.data, 32) :
                            (entry_beats_q[3] ? crc32_bits(entry_crc_q, fetch_req_beat_q.data, 64) :
                                                entry_crc_q);
    assign entry_done = entry_beat && (entry_beats_q == 5'(EntryBeats - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_beats_q  <= '0;
        entry_crc_q    <= '0;
        entry_stored_q <= '0;
        entry_len_q    <= '0;
        entry_error_q  <= 1'b0;
        entry_good_q   <= 1'b0;
      end else if (admit_ctx_start_p[d]) begin
        entry_beats_q <= '0;
        entry_error_q <= 1'b0;
        entry_good_q  <= 1'b0;
      end else if (entry_beat) begin
        entry_beats_q <= entry_beats_q + 1'b1;
        entry_crc_q   <= entry_crc_next;
        entry_error_q <= entry_error_q || fetch_req_beat_q.error;
        if (entry_beats_q == '0) begin
          entry_stored_q <= fetch_req_beat_q.data[63:32];
          entry_len_q    <= fetch_req_beat_q.data[RepairLenFieldW-1:0];
        end
        if (entry_done) begin
          entry_good_q <= !entry_error_q && !fetch_req_beat_q.error &&
                          (~entry_crc_next == entry_stored_q) && (entry_len_q != '0) &&
                          (entry_len_q <= RepairLenFieldW'(RepairLenMax));
        end
      end
    end

    assign entry_mismatch[d] = entry_done && (~entry_crc_next != entry_stored_q);

    // Nothing goes on the ring for a repair before its entry has passed
    a_repair_after_crc :
    assert property (@(posedge clk) disable iff (!rst_n)
      (repair_open_q[d] && chan_host_req_valid[d]) |-> entry_good_q);

    // A MEMORY session only on a repaired domain or one without automatic repair
    a_memory_admit_repaired :
    assert property (@(posedge clk) disable iff (!rst_n)
      (admit_ctx_start_p[d] && !admit_ctx_repair &&
       (admit_ctx_desc.word0.kind == DESC_MEMORY)) |->
        $past(dom_repair_done[d] || !regs_sched_cfg.repair_auto_enable[d]));

    // A repair admission carries REPAIR_WEIGHT into the context
    a_repair_weight_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (admit_ctx_start_p[d] && admit_ctx_repair) |=> (ctx_admit_weight[d] == $past(
        repair_weight_q
    )));
  end

  // ==========================================================================
  // Group sessions
  // ==========================================================================

  logic admit_examined;

  assign admit_examined = admit_head_valid && !admit_head_error;

  chan_cmd_t             group_cmd;
  logic                  group_open_q;
  logic                  group_cmd_fire;
  logic [NumDomains-1:0] group_in;
  logic [NumDomains-1:0] group_members;
  logic                  group_active;

  assign group_cmd      = chan_cmd_t'(group_host_req_data);
  assign group_cmd_fire = group_host_req_valid && host_group_req_ready && !group_open_q;
  assign group_in       = sched_regs_group_status.in_group;
  assign group_members  = sched_regs_group_status.members;
  assign group_active   = sched_regs_group_status.active;

  // A command beat is formed a cycle before it is shown and holds while it
  // waits for ready, so it is judged against the members of that cycle
  logic                  group_cmd_shown_q;
  logic                  group_cmd_new;
  logic [NumDomains-1:0] group_in_prev_q;

  assign group_cmd_new = group_host_req_valid && !group_open_q && !group_cmd_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q      <= 1'b0;
      group_cmd_shown_q <= 1'b0;
      group_in_prev_q   <= '0;
    end else begin
      group_in_prev_q <= group_in;
      if (group_host_req_valid && host_group_req_ready) group_open_q <= !group_host_req_last;
      group_cmd_shown_q <= group_host_req_valid && !group_open_q && !host_group_req_ready;
    end
  end

  // At most one group session, admitted only while none runs
  a_one_group_session :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((admit_ctx_start_p != '0) && admit_ctx_group) |-> !group_active);

  // Group writes only, of a served length, to members of the group
  a_group_request :
  assert property (@(posedge clk) disable iff (!rst_n) group_cmd_fire |->
    ((group_cmd.op == OP_WRITE) && (group_cmd.len != '0) && (group_cmd.len <= LenW'(MaxPayload)) &&
     (group_cmd.dst != '0) && ((group_cmd.dst & ~group_members) == '0)));

  // Exactly the members still in the group, one member included, and no
  // new request once every member has left
  a_group_no_left_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_cmd_new |-> (group_in_prev_q != '0) && (group_cmd.dst == group_in_prev_q));

  // GO goes out only when every member still in the group is ready for it
  a_group_go_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (group_cmd_fire && (group_cmd.addr == EpGo)) |-> ((group_in & ~ctx_group_go_ready) == '0));

  // A member whose tagged status shows ENDED after the START completion has
  // left two cycles later
  logic group_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_started_q <= 1'b0;
    else if (admit_ctx_group && (admit_ctx_start_p != '0)) group_started_q <= 1'b0;
    else if (group_ctx_start_cpl_p) group_started_q <= 1'b1;
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_group_leave
    a_group_ended_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
      (group_started_q && group_in[d] && host_sched_status_valid[d] &&
       (host_sched_status[d].tag == sched_regs_group_status.tag) &&
       (host_sched_status[d].state == SESS_ENDED) && !prog_admit_flush) |-> ##2 !group_in[d]);
  end

  // Requests by type, counts, mask changes, leaves, errors and skips
  logic group_setup;
  logic group_go_left;

  assign group_setup   = (sched_regs_group_status.state == GROUP_SETUP);
  assign group_go_left = (group_in != group_members);

  c_group_config :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.addr == EpCfg0));
  c_group_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.addr == EpMaskBase));
  c_group_setup_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.addr == EpMemSetupBase));
  c_group_preload :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && group_setup && (group_cmd.addr == EpSeedLo));
  c_group_start :
  cover property (@(posedge clk) disable iff (!rst_n) group_cmd_fire && (group_cmd.addr == EpCtrl));
  c_group_go :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.addr == EpGo) && !group_go_left);
  c_group_go_left :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.addr == EpGo) && group_go_left);
  c_group_refill :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (sched_regs_group_status.state == GROUP_RUN) &&
      ((group_cmd.addr == EpSeedLo) || (group_cmd.addr == EpGoldenLo)));
  c_group_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_ctx_group && ($countones(admit_ctx_start_p) == 2));
  c_group_three :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_ctx_group && ($countones(admit_ctx_start_p) == 3));
  c_group_four :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_ctx_group && ($countones(admit_ctx_start_p) == 4));
  c_group_one_member :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && ($countones(group_cmd.dst) == 1) && ($countones(group_members) >= 2));
  c_group_mask_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_cmd_fire && (group_cmd.dst != group_members));
  c_group_member_leaves :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_active && ($past(group_in) & ~group_in) != '0 && (group_in != '0));
  c_group_link_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_ctx_error && host_group_cpl_valid && host_group_cpl.link_error);
  c_group_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_ctx_error && (ctx_group_fetch_error != '0));
  c_group_power_loss :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_ctx_error && ((group_in & ~dom_pwr_on) != '0));
  c_group_skip_heavy :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && admit_head_group && !admit_head_invalid && admit_head_too_heavy);
  c_group_skip_unpowered :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && admit_head_group && !admit_head_invalid && !admit_head_too_heavy &&
      admit_head_unpowered);
  c_group_skip_lone :
  cover property (@(posedge clk) disable iff (!rst_n) admit_examined && admit_head_lone);

  // ==========================================================================
  // Fail drain and chain vectors
  // ==========================================================================

  // Requests in flight on each domain channel, in request order, so that each
  // completion is known by its request
  typedef enum logic [1:0] {
    FLIGHT_OTHER  = 2'd0,
    FLIGHT_HEAD   = 2'd1,
    FLIGHT_CHAIN  = 2'd2,
    FLIGHT_REMOVE = 2'd3
  } flight_kind_e;

  typedef struct packed {
    flight_kind_e kind;
    logic [1:0]   part;
  } flight_t;

  localparam int unsigned FlightDepth = 8;
  localparam int unsigned ChainBeatsChk = ChainEntryBytes / (AxiDataW / 8);

  logic [NumDomains-1:0] chain_push_seen;
  logic [NumDomains-1:0] chain_error_push_seen;
  logic [NumDomains-1:0] chain_stop_seen;
  logic [NumDomains-1:0] chain_rdata_first_seen;
  logic [NumDomains-1:0] chain_table_first_seen;

  for (genvar d = 0; d < NumDomains; d++) begin : g_chain
    flight_t                 flight_q      [FlightDepth];
    logic    [          2:0] flight_wr_q;
    logic    [          2:0] flight_rd_q;
    logic                    first_beat_q;
    chan_cmd_t               cmd;
    logic                    cmd_fire;
    flight_t                 cmd_flight;
    flight_t                 cpl_flight;
    logic                    cpl_valid;
    logic                    cpl_bad;
    logic                    head_flagged;
    logic                    grant;
    logic                    beat;
    logic                    push;
    logic                    stop_cause;

    // Entry in drain: its beats, its chain READs and the expected vector
    logic                    open_q;
    logic                    dead_q;
    logic                    granted_q;
    logic                    error_q;
    logic                    pushed_q;
    logic    [          4:0] owed_q;
    logic    [          4:0] skip_q;
    logic    [          3:0] beats_q;
    logic    [          3:0] parts_q;
    logic    [NumChains-1:0] expected_q;
    logic    [NumChains-1:0] expected_beat;
    logic    [NumChains-1:0] expected_part;
    logic                    entry_beat;
    logic                    chain_part;
    logic                    unused_cmd;

    assign cmd        = chan_cmd_t'(chan_host_req_data[d]);
    assign unused_cmd = ^{cmd.dst, cmd.reserved, cmd.len};
    assign cmd_fire   = chan_host_req_valid[d] && host_chan_req_ready[d] && first_beat_q;
    assign cpl_valid  = host_chan_cpl_valid[d];
    assign cpl_bad    = host_chan_cpl[d].link_error || (host_chan_cpl[d].code != RESP_OK);
    assign cpl_flight = flight_q[flight_rd_q];
    assign head_flagged = cpl_valid && (cpl_flight.kind == FLIGHT_HEAD) && !cpl_bad &&
                          host_chan_cpl[d].rdata[0][31] && host_chan_cpl[d].rdata[0][28];
    assign grant      = fetch_req_grant_p[d] && (req_fetch_req[d].kind == FETCH_CHAIN);
    assign beat       = fetch_req_beat_valid_q && (fetch_req_beat_q.requester == RequesterW'(d)) &&
                        (fetch_req_beat_q.kind == FETCH_CHAIN);
    assign push       = sched_regs_fail_valid_p && (sched_regs_fail.domain == DomIdxW'(d));
    assign entry_beat = beat && granted_q && (skip_q == '0) && (beats_q != 4'(ChainBeatsChk));
    assign chain_part = open_q && cpl_valid && (cpl_flight.kind == FLIGHT_CHAIN) && !cpl_bad;
    assign expected_beat = entry_beat ?
        (NumChains'(fetch_req_beat_q.data) << (AxiDataW * beats_q[2:0])) : '0;
    assign expected_part = chain_part ?
        (NumChains'(host_chan_cpl[d].rdata) << (MaxReadLen * RingW * cpl_flight.part)) : '0;
    assign stop_cause = sched_regs_state.aborting || sched_ep_abort[d] ||
                        (cpl_valid && (cpl_flight.kind == FLIGHT_CHAIN) && cpl_bad);

    always_comb begin
      cmd_flight      = '0;
      cmd_flight.part = cmd.addr[3:2];
      if ((cmd.op == OP_READ) && (cmd.addr == EpFailHead)) cmd_flight.kind = FLIGHT_HEAD;
      else if ((cmd.op == OP_READ) && (cmd.addr[RegAddrW-1:4] == EpChainBase[RegAddrW-1:4]))
        cmd_flight.kind = FLIGHT_CHAIN;
      else if ((cmd.op == OP_WRITE) && (cmd.addr == EpFailRemove)) cmd_flight.kind = FLIGHT_REMOVE;
      else cmd_flight.kind = FLIGHT_OTHER;
    end

    always_ff @(posedge clk) begin
      if (cmd_fire) flight_q[flight_wr_q] <= cmd_flight;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_beat_q <= 1'b1;
        flight_wr_q  <= '0;
        flight_rd_q  <= '0;
      end else begin
        if (chan_host_req_valid[d] && host_chan_req_ready[d])
          first_beat_q <= chan_host_req_last[d];
        if (cmd_fire) flight_wr_q <= flight_wr_q + 1'b1;
        if (cpl_valid) flight_rd_q <= flight_rd_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q     <= 1'b0;
        dead_q     <= 1'b0;
        granted_q  <= 1'b0;
        error_q    <= 1'b0;
        pushed_q   <= 1'b0;
        owed_q     <= '0;
        skip_q     <= '0;
        beats_q    <= '0;
        parts_q    <= '0;
        expected_q <= '0;
      end else begin
        owed_q <= owed_q + (grant ? 5'(ChainBeatsChk) : '0) - 5'(beat);

        if (cpl_valid && (cpl_flight.kind == FLIGHT_HEAD)) begin
          open_q     <= head_flagged;
          dead_q     <= 1'b0;
          granted_q  <= 1'b0;
          error_q    <= 1'b0;
          pushed_q   <= 1'b0;
          beats_q    <= '0;
          parts_q    <= '0;
          expected_q <= '0;
        end else begin
          if (push) begin
            open_q   <= 1'b0;
            pushed_q <= 1'b1;
          end
          if (open_q && stop_cause) dead_q <= 1'b1;

          // The entry's burst is the first chain grant after its head, and
          // its beats follow every beat still owed at that grant
          if (open_q && !granted_q && grant) begin
            granted_q <= 1'b1;
            skip_q    <= owed_q - 5'(beat);
          end else if (beat && granted_q && (skip_q != '0)) begin
            skip_q <= skip_q - 1'b1;
          end

          if (entry_beat) begin
            beats_q <= beats_q + 1'b1;
            error_q <= error_q || fetch_req_beat_q.error;
          end
          if (chain_part) parts_q[cpl_flight.part] <= 1'b1;
          expected_q <= expected_q ^ expected_beat ^ expected_part;
        end
      end
    end

    // A flagged entry is pushed only when all its table beats and all four
    // chain READs are in, with the XOR of both, and never after a stop
    a_chain_flag_after_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      (push && sched_regs_fail.chain) |-> open_q)
    else $error("fail entry pushed with its chain flag and no flagged head");

    a_chain_push_after_all :
    assert property (@(posedge clk) disable iff (!rst_n)
      (push && open_q) |-> ((beats_q == 4'(ChainBeatsChk)) && (parts_q == '1)))
    else $error("chain entry pushed before its table beats and chain READs were in");

    a_chain_vector :
    assert property (@(posedge clk) disable iff (!rst_n)
      (push && open_q && sched_regs_fail.chain) |-> (sched_regs_chain == expected_q))
    else $error("chain vector differs from the table entry XOR the chain registers");

    a_chain_error_flag_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      (push && open_q) |-> (sched_regs_fail.chain == !error_q))
    else $error("chain flag of a pushed entry differs from its table read result");

    a_chain_no_push_after_stop :
    assert property (@(posedge clk) disable iff (!rst_n) (push && open_q) |-> !dead_q)
    else $error("chain entry pushed after its drain stopped");

    a_remove_after_push :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_fire && (cmd_flight.kind == FLIGHT_REMOVE)) |-> pushed_q)
    else $error("fail entry removed before it was pushed");

    // A chain table error leaves the session and the group alone
    a_chain_error_no_session_error :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat && fetch_req_beat_q.error && !(cpl_valid && cpl_bad) && dom_pwr_on[d] &&
       !group_ctx_error) |-> !ctx_session_error[d])
    else $error("chain table error raised the session error");

    a_chain_error_no_group_error :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat && fetch_req_beat_q.error) |-> !ctx_group_fetch_error[d])
    else $error("chain table error raised the group fetch error");

    assign chain_push_seen[d]        = push && open_q && sched_regs_fail.chain;
    assign chain_error_push_seen[d]  = push && open_q && error_q;
    assign chain_stop_seen[d]        = open_q && !dead_q && stop_cause;
    assign chain_rdata_first_seen[d] = entry_beat && (beats_q == 4'(ChainBeatsChk - 1)) &&
                                       (parts_q == '1);
    assign chain_table_first_seen[d] = open_q && cpl_valid && (cpl_flight.kind == FLIGHT_CHAIN) &&
                                       ($countones(parts_q) == 3) &&
                                       (beats_q == 4'(ChainBeatsChk));
  end

  c_chain_push :
  cover property (@(posedge clk) disable iff (!rst_n) chain_push_seen != '0);
  c_chain_push_member :
  cover property (@(posedge clk) disable iff (!rst_n)
    ((chain_push_seen & sched_regs_group_status.in_group) != '0) &&
    sched_regs_group_status.active);
  c_chain_table_error_push :
  cover property (@(posedge clk) disable iff (!rst_n) chain_error_push_seen != '0);
  c_chain_table_error_push_member :
  cover property (@(posedge clk) disable iff (!rst_n)
    ((chain_error_push_seen & sched_regs_group_status.in_group) != '0) &&
    sched_regs_group_status.active);
  c_chain_stop_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) chain_stop_seen != '0);
  c_chain_rdata_before_table :
  cover property (@(posedge clk) disable iff (!rst_n) chain_rdata_first_seen != '0);
  c_chain_table_before_rdata :
  cover property (@(posedge clk) disable iff (!rst_n) chain_table_first_seen != '0);

  // ==========================================================================
  // Abort lines while no program runs
  // ==========================================================================

  // The line is raised only for an endpoint busy with a session that the
  // scheduler did not admit, while no program runs, and falls once the
  // endpoint and its channel are idle
  logic [NumDomains-1:0] idle_abort_q;
  logic [NumDomains-1:0] idle_abort_cause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_abort_q       <= '0;
      idle_abort_cause_q <= '0;
    end else begin
      idle_abort_q       <= prog_idle_abort;
      idle_abort_cause_q <= {NumDomains{prog_program_idle && (abort_req || regs_sched_sw_abort_p)}} &
                            ~ep_sched_idle & ctx_admit_idle & ~ctx_repair;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_idle_abort
    logic line_idle_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) line_idle_q <= 1'b0;
      else line_idle_q <= prog_idle_abort[d] && ep_sched_idle[d] && host_sched_idle[d];
    end

    a_idle_abort_raise :
    assert property (@(posedge clk) disable iff (!rst_n)
      (prog_idle_abort[d] && !idle_abort_q[d]) |-> idle_abort_cause_q[d])
    else $error("abort line raised outside an abort while no program runs");

    a_idle_abort_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      (idle_abort_q[d] && !line_idle_q) |-> prog_idle_abort[d])
    else $error("abort line fell before the endpoint and its channel were idle");

    a_idle_abort_fall :
    assert property (@(posedge clk) disable iff (!rst_n) line_idle_q |-> !prog_idle_abort[d])
    else $error("abort line held after the endpoint and its channel were idle");

    a_idle_abort_line :
    assert property (@(posedge clk) disable iff (!rst_n) prog_idle_abort[d] |-> sched_ep_abort[d])
    else $error("abort line not on the endpoint port");
  end

  c_idle_abort_line :
  cover property (@(posedge clk) disable iff (!rst_n) (prog_idle_abort & ~idle_abort_q) != '0);
  c_idle_abort_software :
  cover property (@(posedge clk) disable iff (!rst_n)
    ((prog_idle_abort & ~idle_abort_q) != '0) && !abort_req);

  // ==========================================================================
  // Cover points
  // ==========================================================================


  // Program started by each trigger
  c_trigger_sw :
  cover property (@(posedge clk) disable iff (!rst_n)
      prog_admit_start_p && (sched_regs_state.trigger == TRIG_SW));
  c_trigger_key_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      prog_admit_start_p && (sched_regs_state.trigger == TRIG_KEY_ON));
  c_trigger_key_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      prog_admit_start_p && (sched_regs_state.trigger == TRIG_KEY_OFF));
  c_trigger_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      prog_admit_start_p && (sched_regs_state.trigger == TRIG_TIMER));
  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sched_regs_start_refused_p);
  c_key_on_aborts_key_off :
  cover property (@(posedge clk) disable iff (!rst_n) prog_keyon_abort);

  // Program abort and read error
  c_program_abort :
  cover property (@(posedge clk) disable iff (!rst_n) sched_regs_state.aborting);
  c_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) sched_regs_axi_error_p);

  // Admission outcomes
  c_budget_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && !admit_head_invalid && !admit_head_too_heavy &&
      !admit_head_unpowered && !admit_head_fits);
  c_skip_too_heavy :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && !admit_head_invalid && admit_head_too_heavy);
  c_skip_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) admit_examined && admit_head_invalid);
  c_skip_unpowered :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && !admit_head_invalid && !admit_head_too_heavy && admit_head_unpowered);
  c_four_sessions :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_admit_weight_held == '1);
  c_budget_drop_at_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      budget_drop && (admit_ctx_start_p != '0) && (weight_held_sum == '0));

  // Repairs and memory sessions
  c_repair_fuse_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      (sched_regs_repair_pending != '0) && !fuse_shadow_valid);
  c_repair_req_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_cycle_q && ((regs_sched_cfg.repair_auto_enable & ~dom_repair_done) != '0));
  c_repair_req_power :
  cover property (@(posedge clk) disable iff (!rst_n)
      (sched_regs_power_return_p & $past(regs_sched_cfg.repair_auto_enable)) != '0);
  c_repair_req_software :
  cover property (@(posedge clk) disable iff (!rst_n) regs_sched_repair_req_p != '0);
  c_repair_crc_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) entry_mismatch != '0);
  c_memory_wait_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && !admit_head_invalid && !admit_head_too_heavy &&
      !admit_head_unpowered && admit_head_repair_wait);
  c_memory_skip_unrepaired :
  cover property (@(posedge clk) disable iff (!rst_n)
      admit_examined && !admit_head_invalid && !admit_head_too_heavy &&
      !admit_head_unpowered && !admit_head_repair_wait && admit_head_unrepaired);

  logic unused_inputs;
  assign unused_inputs = ^{regs_sched_cfg, admit_ctx_desc, host_group_cpl, req_fetch_req};

endmodule

// The scheduler's registers take rst_n through u_run_rst, so the checker
// follows that reset rather than the port
bind jlb_sched jlb_sched_chk #(
    .ScanEnOneCycle(ScanEnOneCycle)
) u_jlb_sched_chk (
    .*,
    .rst_n               (run_rst_n),
    .fetch_pending_beats (u_fetch.pending_beats_q),
    .prog_keyon_abort    (u_prog.keyon_abort),
    .admit_head_valid    (u_admit.head_valid),
    .admit_head_error    (u_admit.head_error),
    .admit_head_invalid  (u_admit.head_invalid),
    .admit_head_too_heavy(u_admit.head_too_heavy),
    .admit_head_unpowered(u_admit.head_unpowered),
    .admit_head_fits     (u_admit.head_fits),
    .admit_ctx_repair    (u_admit.admit_ctx_repair),
    .admit_head_repair_wait(u_admit.head_repair_wait),
    .admit_head_unrepaired(u_admit.head_unrepaired),
    .admit_head_group    (u_admit.head_group),
    .admit_head_lone     (u_admit.head_lone),
    .ctx_session_error   ({g_ctx[3].u_ctx.session_error, g_ctx[2].u_ctx.session_error,
                           g_ctx[1].u_ctx.session_error, g_ctx[0].u_ctx.session_error}),
    .prog_program_idle   (u_prog.program_idle),
    .prog_idle_abort     (u_prog.idle_abort_q)
);
