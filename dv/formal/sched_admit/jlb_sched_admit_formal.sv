// ============================================================================
// jlb_sched_admit_formal.sv
// Formal harness for power-budget admission
// ============================================================================

module jlb_sched_admit_formal
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  prog_go,
    input logic                  prog_stop,
    input logic                  prog_leave,
    input logic                  fetch_grant,
    input logic                  beat_valid,
    input logic                  beat_error,
    input logic [  AxiDataW-1:0] beat_data,
    input logic [   BudgetW-1:0] budget,
    input logic [NumDomains-1:0] session_end,
    input logic [NumDomains-1:0] session_settled,
    input logic [NumDomains-1:0] ep_idle,
    input logic [NumDomains-1:0] host_idle,
    input logic [NumDomains-1:0] pwr_on,
    input logic                  report_ready,
    input logic [NumDomains-1:0] repair_want,
    input logic [NumDomains-1:0] repair_wait,
    input logic [NumDomains-1:0] repair_loaded,
    input logic [NumDomains-1:0] repair_auto,
    input logic [   WeightW-1:0] repair_weight,
    input logic                  repair_block,
    input logic                  group_end
);

  localparam int unsigned SumW = BudgetW + 2;
  localparam int unsigned TagFieldW = 3;
  localparam int unsigned WaitW = 4;
  localparam int unsigned AdmitBound = 5;
  // Domains 0 and 3 have no one-cycle scan enable
  localparam logic [NumDomains-1:0] ScanEnOneCycle = 4'b0110;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  typedef enum logic [1:0] {
    PROG_IDLE = 2'd0,
    PROG_RUN  = 2'd1,
    PROG_STOP = 2'd2
  } prog_state_e;

  prog_state_e                               prog_state_q;
  logic                                      prog_start_p;
  logic                                      admit_prog_last_p;
  logic                                      admit_prog_desc_error;
  logic                                      admit_prog_idle;
  logic                                      admit_fetch_req_valid;
  fetch_req_t                                admit_fetch_req;
  fetch_beat_t                               fetch_beat;
  logic        [NumDomains-1:0]              ctx_idle_q;
  logic        [NumDomains-1:0]              ctx_held_q;
  logic        [NumDomains-1:0][WeightW-1:0] ctx_weight_q;
  logic        [NumDomains-1:0]              admit_ctx_start_p;
  desc_t                                     admit_ctx_desc;
  logic        [      TagW-1:0]              admit_ctx_tag;
  logic                                      admit_ctx_repair;
  logic                                      admit_ctx_group;
  logic                                      admit_group_start_p;
  logic                                      group_busy_q;
  logic                                      admit_report_valid;
  logic        [   DomIdxW-1:0]              admit_report_domain;
  verdict_e                                  admit_report_verdict;
  logic                                      admit_launch_skip_p;
  logic        [           2:0]              beat_count_q;
  logic                                      beat_last;

  assign beat_last = beat_count_q == 3'(DescBeats - 1);

  always_comb begin
    fetch_beat           = '0;
    fetch_beat.requester = RequesterW'(DescRequester);
    fetch_beat.kind      = FETCH_DESC;
    fetch_beat.error     = beat_error;
    fetch_beat.last      = beat_last;
    fetch_beat.data      = beat_data;
  end

  jlb_sched_admit #(
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prog_admit_start_p    (prog_start_p),
      .prog_admit_base       ('0),
      .prog_admit_enable     (prog_state_q == PROG_RUN),
      .prog_admit_flush      (prog_state_q == PROG_STOP),
      .admit_prog_last_p     (admit_prog_last_p),
      .admit_prog_desc_error (admit_prog_desc_error),
      .admit_prog_idle       (admit_prog_idle),
      .admit_fetch_req_valid (admit_fetch_req_valid),
      .admit_fetch_req       (admit_fetch_req),
      .fetch_admit_grant_p   (fetch_grant),
      .fetch_admit_beat_valid(beat_valid),
      .fetch_admit_beat      (fetch_beat),
      .regs_admit_budget     (budget),
      .repair_admit_want     (repair_want),
      .repair_admit_wait     (repair_wait),
      .repair_admit_loaded   (repair_loaded),
      .regs_admit_repair_auto(repair_auto),
      .regs_admit_repair_weight(repair_weight),
      .regs_admit_repair_base('0),
      .prog_admit_repair_block(repair_block),
      .ctx_admit_idle        (ctx_idle_q),
      .ctx_admit_weight_held (ctx_held_q),
      .ctx_admit_weight      (ctx_weight_q),
      .ep_admit_idle         (ep_idle),
      .host_admit_idle       (host_idle),
      .dom_admit_pwr_on      (pwr_on),
      .group_admit_idle      (!group_busy_q),
      .admit_ctx_start_p     (admit_ctx_start_p),
      .admit_ctx_desc        (admit_ctx_desc),
      .admit_ctx_tag         (admit_ctx_tag),
      .admit_ctx_repair      (admit_ctx_repair),
      .admit_ctx_group       (admit_ctx_group),
      .admit_group_start_p   (admit_group_start_p),
      .admit_report_valid    (admit_report_valid),
      .admit_report_domain   (admit_report_domain),
      .admit_report_verdict  (admit_report_verdict),
      .report_admit_ready    (report_ready),
      .admit_regs_launch_skip_p(admit_launch_skip_p)
  );

  // ==========================================================================
  // Program sequencer
  // ==========================================================================

  // A program starts only when the admission side is idle and leaves RUN at
  // its last descriptor, at a read error or at any time by abort.
  assign prog_start_p = (prog_state_q == PROG_IDLE) && prog_go && admit_prog_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_state_q <= PROG_IDLE;
    end else begin
      unique case (prog_state_q)
        PROG_IDLE: if (prog_start_p) prog_state_q <= PROG_RUN;
        PROG_RUN:
        if (prog_stop || admit_prog_last_p || admit_prog_desc_error) prog_state_q <= PROG_STOP;
        PROG_STOP: if (prog_leave && admit_prog_idle) prog_state_q <= PROG_IDLE;
        default: prog_state_q <= PROG_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Descriptor reads
  // ==========================================================================

  // One read at a time, granted only while requested, beats after the grant
  // with any gaps
  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      beat_count_q  <= '0;
    end else begin
      if (fetch_grant) outstanding_q <= 1'b1;
      else if (beat_valid && beat_last) outstanding_q <= 1'b0;
      if (beat_valid) beat_count_q <= beat_count_q + 1'b1;
    end
  end

  always_comb begin
    if (fetch_grant) assume (admit_fetch_req_valid && !outstanding_q);
    if (beat_valid) assume (outstanding_q);
  end

  // ==========================================================================
  // Descriptors of the running program
  // ==========================================================================

  // A descriptor belongs to the program when its last beat arrives in RUN.
  // Beat 4 (mask table address) carries its number in the program.
  typedef struct packed {
    logic                  error;
    logic                  invalid;
    logic                  memory;
    logic [DomIdxW-1:0]    domain;
    logic [WeightW-1:0]    weight;
    logic [TagFieldW-1:0]  number;
    logic [NumDomains-1:0] domains;
    logic                  group;
    logic                  lone;
    logic [SumW-1:0]       total;
    logic                  launch_bad;
  } shadow_t;

  desc_word0_t                 beat_word0;
  logic                        shadow_error_q;
  desc_word0_t                 shadow_word0_q;
  logic                        shadow_window_zero_q;
  logic        [TagFieldW-1:0] push_number_q;
  logic                        shadow_push;
  shadow_t                     shadow_new;
  shadow_t                     shadow_mem_q         [2];
  logic        [          1:0] shadow_count_q;
  logic                        shadow_rd_q;
  logic                        shadow_wr_q;
  shadow_t                     head;
  logic                        admitted;
  logic                        skipped;
  logic                        shadow_pop;
  logic                        report_prev_q;

  assign beat_word0  = desc_word0_t'(beat_data);
  assign shadow_push = beat_valid && beat_last && (prog_state_q == PROG_RUN);

  // Kinds 2 and 3 are refused like invalid descriptors
  function automatic logic desc_invalid(input desc_word0_t word0, input logic window_zero);
    desc_mem_word0_t mem_word0;
    mem_word0 = desc_mem_word0_t'(word0);
    unique case (word0.kind)
      DESC_LOGIC:
      return window_zero || (word0.pattern_count == '0) || (word0.reseed_interval == '0);
      DESC_MEMORY: return (mem_word0.mem_enable == '0) || (mem_word0.bg_enable == '0);
      default: return 1'b1;
    endcase
  endfunction

  always_comb begin
    if (beat_valid && (beat_count_q == 3'd4)) begin
      assume (beat_data[TagFieldW-1:0] == push_number_q);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && (beat_count_q == 3'd0)) shadow_word0_q <= beat_word0;
    if (beat_valid && (beat_count_q == 3'd1))
      shadow_window_zero_q <= (beat_data[WindowW-1:0] == '0);
    if (beat_valid)
      shadow_error_q <= (beat_count_q == 3'd0) ? beat_error : (shadow_error_q || beat_error);
  end

  always_comb begin
    shadow_new.error = shadow_error_q || beat_error;
    shadow_new.invalid = desc_invalid(shadow_word0_q, shadow_window_zero_q);
    shadow_new.memory = (shadow_word0_q.kind == DESC_MEMORY);
    shadow_new.domain = shadow_word0_q.domain;
    shadow_new.weight = shadow_word0_q.weight;
    shadow_new.number = push_number_q;
    shadow_new.group = ($countones(shadow_word0_q.members) >= 2);
    shadow_new.lone = ($countones(shadow_word0_q.members) == 1);
    shadow_new.domains = (shadow_word0_q.members != '0) ? shadow_word0_q.members :
                                                          (NumDomains'(1) << shadow_word0_q.domain);
    shadow_new.total = SumW'(shadow_word0_q.weight) * SumW'($countones(shadow_new.domains));
    shadow_new.launch_bad = launch_bad(shadow_word0_q, shadow_new.domains);
  end

  // LOS or a settle of 0 on a domain without a one-cycle scan enable, or a
  // MEMORY descriptor with the launch or chain capture bit
  function automatic logic launch_bad(input desc_word0_t word0,
                                      input logic [NumDomains-1:0] domains);
    unique case (word0.kind)
      DESC_LOGIC:
      return (word0.launch_shift || (word0.settle == '0)) && ((domains & ~ScanEnOneCycle) != '0);
      DESC_MEMORY: return word0.launch_shift || word0.chain_capture;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [DomIdxW-1:0] lowest_domain(input logic [NumDomains-1:0] domains);
    for (int d = NumDomains - 1; d >= 0; d--) if (domains[d]) lowest_domain = DomIdxW'(d);
  endfunction

  assign head       = shadow_mem_q[shadow_rd_q];
  assign admitted   = (admit_ctx_start_p != '0) && !admit_ctx_repair;
  assign skipped    = admit_report_valid && !report_prev_q;
  assign shadow_pop = admitted || skipped;

  always_ff @(posedge clk) begin
    if (shadow_push) shadow_mem_q[shadow_wr_q] <= shadow_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
      shadow_rd_q    <= 1'b0;
      shadow_wr_q    <= 1'b0;
      push_number_q  <= '0;
      report_prev_q  <= 1'b0;
    end else begin
      report_prev_q <= admit_report_valid;
      if (prog_start_p || (prog_state_q == PROG_STOP)) begin
        shadow_count_q <= '0;
        shadow_rd_q    <= 1'b0;
        shadow_wr_q    <= 1'b0;
        push_number_q  <= '0;
      end else begin
        if (shadow_push) begin
          shadow_wr_q   <= !shadow_wr_q;
          push_number_q <= push_number_q + 1'b1;
        end
        if (shadow_pop) shadow_rd_q <= !shadow_rd_q;
        shadow_count_q <= shadow_count_q + 2'(shadow_push) - 2'(shadow_pop);
      end
    end
  end

  // ==========================================================================
  // Session contexts
  // ==========================================================================

  // A group session runs from its start pulse until any later time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_busy_q <= 1'b0;
    else if (admit_group_start_p) group_busy_q <= 1'b1;
    else if (group_end) group_busy_q <= 1'b0;
  end

  // A context holds the weight from the cycle after its start pulse until the
  // session ends at any time, then returns to idle at any later time
  logic [SumW-1:0] held_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_idle_q <= '1;
      ctx_held_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (admit_ctx_start_p[d]) begin
          ctx_idle_q[d] <= 1'b0;
          ctx_held_q[d] <= 1'b1;
        end else if (ctx_held_q[d]) begin
          if (session_end[d]) ctx_held_q[d] <= 1'b0;
        end else if (session_settled[d]) begin
          ctx_idle_q[d] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (admit_ctx_start_p[d]) ctx_weight_q[d] <= admit_ctx_desc.word0.weight;
    end
  end

  always_comb begin
    held_sum = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (ctx_held_q[d]) held_sum = held_sum + SumW'(ctx_weight_q[d]);
    end
  end

  // A repair goes ahead of the head when a domain wants one and it fits under
  // the registered sum, as the head does
  logic repair_go;

  // ==========================================================================
  // Budget of the cycle before
  // ==========================================================================

  logic [BudgetW-1:0] budget_q;
  logic [WeightW-1:0] repair_weight_q;
  logic [SumW-1:0]    held_sum_prev_q;
  logic               repair_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q        <= '0;
      repair_weight_q <= '0;
      held_sum_prev_q <= '0;
      repair_ready_q  <= 1'b0;
    end else begin
      budget_q        <= budget;
      repair_weight_q <= repair_weight;
      held_sum_prev_q <= held_sum;
      repair_ready_q  <= repair_go;
    end
  end

  assign repair_go = ((repair_want & ctx_idle_q & ep_idle & host_idle & pwr_on) != '0) &&
                     ((held_sum_prev_q + SumW'(repair_weight)) <= SumW'(budget)) &&
                     !repair_block;

  // Weight of any admission, repairs included
  logic            any_admitted;
  logic [SumW-1:0] admitted_weight;

  assign any_admitted = admit_ctx_start_p != '0;
  assign admitted_weight = admit_ctx_repair ? SumW'(repair_weight_q) :
                           admit_ctx_group ? SumW'(admit_ctx_desc.word0.weight) *
                                             SumW'($countones(admit_ctx_start_p)) :
                                             SumW'(admit_ctx_desc.word0.weight);

  // ==========================================================================
  // Head conditions of the cycle before
  // ==========================================================================

  // A MEMORY head waits while its domain has a repair request, and is refused
  // when automatic repair is on and the repair is not loaded
  logic head_present;
  logic head_fits;
  logic head_heavy;
  logic head_repair_wait;
  logic head_unrepaired;
  logic head_ready;
  logic head_ready_q;
  logic head_fits_q;
  logic head_refused_q;
  logic head_unpowered_q;
  logic head_unrepaired_q;
  logic group_busy_prev_q;

  assign head_present = (shadow_count_q != '0) && (prog_state_q == PROG_RUN);
  // A group waits for a repair request of any member, and a MEMORY group is
  // refused for a member that is unrepaired with no request pending
  assign head_heavy = head.total > SumW'(budget);
  assign head_fits = (held_sum + head.total) <= SumW'(budget);
  assign head_repair_wait = head.group ? ((head.domains & repair_wait) != '0) :
                                         (head.memory && repair_wait[head.domain]);
  assign head_unrepaired = head.group ?
      (head.memory && ((head.domains & repair_auto & ~repair_loaded & ~repair_wait) != '0)) :
      (head.memory && repair_auto[head.domain] && !repair_loaded[head.domain]);
  assign head_ready   = head_present && !head.error && !head.invalid && !head.lone &&
                        !head.launch_bad &&
                        ((head.domains & ~pwr_on) == '0) &&
                        !head_repair_wait && !head_unrepaired &&
                        ((head.domains & ~(ctx_idle_q & ep_idle & host_idle)) == '0) &&
                        (!head.group || !group_busy_q) && head_fits && !repair_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q      <= 1'b0;
      head_fits_q       <= 1'b0;
      head_refused_q    <= 1'b0;
      head_unpowered_q  <= 1'b0;
      head_unrepaired_q <= 1'b0;
      group_busy_prev_q <= 1'b0;
    end else begin
      head_ready_q      <= head_ready;
      head_fits_q       <= head_fits;
      head_refused_q    <= head.invalid || head_heavy || head.lone || head.launch_bad;
      head_unpowered_q  <= ((head.domains & ~pwr_on) != '0);
      head_unrepaired_q <= head.group ? head_unrepaired : (!head_repair_wait && head_unrepaired);
      group_busy_prev_q <= group_busy_q;
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (!head_ready || admit_report_valid || shadow_pop || any_admitted || (budget != budget_q))
      wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // admitted in program order, the head and nothing else
      a_admit_head :
      assert (!admitted || ((shadow_count_q != '0) && !head.error &&
                            (admit_ctx_desc.mask_addr[TagFieldW-1:0] == head.number) &&
                            (admit_ctx_start_p == head.domains) &&
                            (admit_ctx_group == head.group)));
      a_skip_head :
      assert (!skipped || ((shadow_count_q != '0) && !head.error &&
                           (admit_report_domain == lowest_domain(head.domains))));

      // a group session is admitted only while no other runs, and holds its
      // weight once per member
      a_one_group :
      assert (!admit_group_start_p || (admitted && admit_ctx_group && !group_busy_q &&
                                       !group_busy_prev_q));
      a_queue_bound : assert (shadow_count_q <= 2'd2);

      // admitted against the held weight and the budget of that cycle
      a_admit_fits : assert (!admitted || (head_ready_q && head_fits_q));

      // every admission, repairs included, fits the budget of its decision cycle
      a_admit_within_budget :
      assert (!any_admitted || ((held_sum_prev_q + admitted_weight) <= SumW'(budget_q)));

      // a repair goes to an idle, powered domain that asked for one
      a_repair_wanted : assert (!(any_admitted && admit_ctx_repair) || repair_ready_q);

      // a skip is an error for an invalid or too heavy descriptor or an
      // unrepaired memory domain, not run for an unpowered domain, and never
      // hides a descriptor that fits
      a_skip_error :
      assert (!(skipped && (admit_report_verdict == VERDICT_ERROR)) || head_refused_q ||
              (!head_unpowered_q && head_unrepaired_q));
      a_skip_not_run :
      assert (!(skipped && (admit_report_verdict == VERDICT_NOT_RUN)) ||
              (!head_refused_q && head_unpowered_q));
      // the launch rule is never broken by an admission, and each skip it
      // makes is counted once
      a_admit_launch_rule : assert (!admitted || !head.launch_bad);
      a_launch_skip_pulse :
      assert (admit_launch_skip_p == (skipped && (shadow_count_q != '0) && head.launch_bad));

      a_skip_verdict :
      assert (!skipped || (admit_report_verdict == VERDICT_ERROR) ||
              (admit_report_verdict == VERDICT_NOT_RUN));

      // a ready head is admitted within the bound
      a_admit_in_time : assert (wait_q < WaitW'(AdmitBound));
    end
  end

  // ==========================================================================
  // Invariants that make the properties inductive
  // ==========================================================================

  logic [SumW-1:0] held_sum_q;
  logic            start_1_q;
  logic            start_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sum_q <= '0;
      start_1_q  <= 1'b0;
      start_2_q  <= 1'b0;
    end else begin
      held_sum_q <= held_sum;
      start_1_q  <= any_admitted;
      start_2_q  <= start_1_q;
    end
  end

  logic [1:0] slot_used;

  assign slot_used[0] = (shadow_count_q == 2'd2) || ((shadow_count_q == 2'd1) && !shadow_rd_q);
  assign slot_used[1] = (shadow_count_q == 2'd2) || ((shadow_count_q == 2'd1) && shadow_rd_q);

  always_comb begin
    if (rst_n) begin
      h_inflight : assert (u_admit.desc_inflight_q == outstanding_q);
      h_beat_index : assert (u_admit.beat_index_q == beat_count_q);
      h_idle_quiet : assert ((prog_state_q != PROG_IDLE) || !outstanding_q);
      h_discard :
      assert (!u_admit.desc_discard_q || ((prog_state_q == PROG_STOP) && outstanding_q));
      h_count : assert (shadow_count_q == (u_admit.queue_count_q + 2'(shadow_pop)));
      h_rd_ptr : assert ((shadow_rd_q ^ shadow_pop) == u_admit.queue_rd_ptr_q);
      h_wr_ptr : assert (shadow_wr_q == u_admit.queue_wr_ptr_q);
      h_ptr_parity : assert (shadow_wr_q == (shadow_rd_q ^ shadow_count_q[0]));
      h_mid_read : assert ((beat_count_q == '0) || outstanding_q);
      h_room : assert (!outstanding_q || (u_admit.queue_count_q <= 2'd1));
      h_idle_empty : assert ((prog_state_q != PROG_IDLE) || (shadow_count_q == '0));
      h_sum : assert (u_admit.weight_sum_q == held_sum_q);
      h_holdoff_3 : assert ((u_admit.holdoff_q == 2'd3) == any_admitted);
      h_holdoff_2 : assert ((u_admit.holdoff_q == 2'd2) == start_1_q);
      h_holdoff_1 : assert ((u_admit.holdoff_q == 2'd1) == start_2_q);
      h_no_skip_and_admit : assert (!(admitted && skipped));
      h_held_busy : assert ((ctx_held_q & ctx_idle_q) == '0);
      if (any_admitted) h_admit_to_idle : assert ((admit_ctx_start_p & ~ctx_idle_q) == '0);
      h_repair_flag : assert (!admit_ctx_repair || any_admitted);
      h_group_flag : assert (admit_group_start_p == (admitted && admit_ctx_group));
      h_group_repair : assert (!(admit_ctx_group && admit_ctx_repair));
      if (admit_report_valid && !report_prev_q) begin
        h_report_fresh :
        assert ((shadow_count_q != '0) && (u_admit.report_mask_q == head.domains));
      end
      if (any_admitted && admit_ctx_group) h_group_from_idle : assert (!group_busy_q);

      if ((prog_state_q == PROG_RUN) && (beat_count_q != '0)) begin
        h_word0 :
        assert ((u_admit.assembly_q.word0.weight == shadow_word0_q.weight) &&
                (u_admit.assembly_q.word0.members == shadow_word0_q.members) &&
                (u_admit.assembly_q.word0.domain == shadow_word0_q.domain) &&
                (u_admit.assembly_q.word0.last == shadow_word0_q.last) &&
                (u_admit.assembly_q.word0.pattern_count == shadow_word0_q.pattern_count) &&
                (u_admit.assembly_q.word0.reseed_interval == shadow_word0_q.reseed_interval) &&
                (u_admit.assembly_q.word0.kind == shadow_word0_q.kind) &&
                (u_admit.assembly_q.word0.launch_shift == shadow_word0_q.launch_shift) &&
                (u_admit.assembly_q.word0.chain_capture == shadow_word0_q.chain_capture) &&
                (u_admit.assembly_q.word0.settle == shadow_word0_q.settle));
        h_error : assert (u_admit.assembly_error_q == shadow_error_q);
      end
      if ((prog_state_q == PROG_RUN) && (beat_count_q > 3'd1)) begin
        h_window : assert ((u_admit.assembly_q.window_len == '0) == shadow_window_zero_q);
      end
      if ((prog_state_q == PROG_RUN) && (beat_count_q > 3'd4)) begin
        h_number : assert (u_admit.assembly_q.mask_addr[TagFieldW-1:0] == push_number_q);
      end
      if (beat_count_q == '0) h_error_clear : assert (!u_admit.assembly_error_q);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_slot
    desc_t                   rtl_entry;
    logic                    rtl_error;
    logic [WeightW+1:0]      rtl_total;
    logic                    rtl_group;
    logic                    rtl_lone;
    logic                    rtl_launch;

    assign rtl_entry = u_admit.queue_mem_q[p];
    assign rtl_error = u_admit.queue_error_q[p];
    assign rtl_total = u_admit.queue_total_q[p];
    assign rtl_group = u_admit.queue_group_q[p];
    assign rtl_lone  = u_admit.queue_lone_q[p];
    assign rtl_launch = u_admit.queue_launch_q[p];

    always_comb begin
      if (rst_n && slot_used[p]) begin
        h_slot :
        assert ((rtl_entry.word0.weight == shadow_mem_q[p].weight) &&
                (rtl_entry.word0.domain == shadow_mem_q[p].domain) &&
                ((rtl_entry.word0.kind == DESC_MEMORY) == shadow_mem_q[p].memory) &&
                (rtl_error == shadow_mem_q[p].error) &&
                (rtl_entry.mask_addr[TagFieldW-1:0] == shadow_mem_q[p].number) &&
                (desc_invalid(rtl_entry.word0, rtl_entry.window_len == '0) ==
                 shadow_mem_q[p].invalid) &&
                (rtl_entry.word0.members == shadow_mem_q[p].domains ||
                 (rtl_entry.word0.members == '0 &&
                  shadow_mem_q[p].domains == (NumDomains'(1) << rtl_entry.word0.domain))) &&
                (SumW'(rtl_total) == shadow_mem_q[p].total) &&
                (rtl_group == shadow_mem_q[p].group) && (rtl_lone == shadow_mem_q[p].lone) &&
                (rtl_launch == shadow_mem_q[p].launch_bad));
        h_shadow_launch :
        assert (shadow_mem_q[p].launch_bad ==
                launch_bad(rtl_entry.word0, shadow_mem_q[p].domains));
        h_shadow_group :
        assert (shadow_mem_q[p].group == ($countones(shadow_mem_q[p].domains) >= 2));
        h_shadow_lone :
        assert (shadow_mem_q[p].lone == (($countones(shadow_mem_q[p].domains) == 1) &&
                                         (rtl_entry.word0.members != '0)));
        h_shadow_total :
        assert (shadow_mem_q[p].total == SumW'(shadow_mem_q[p].weight) *
                                         SumW'($countones(shadow_mem_q[p].domains)));
        h_shadow_domains :
        assert ((rtl_entry.word0.members != '0) ||
                (shadow_mem_q[p].domains == (NumDomains'(1) << shadow_mem_q[p].domain)));
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{admit_fetch_req, admit_ctx_tag};

endmodule
