// ============================================================================
// jlb_sched_admit.sv
// Descriptor fetch, queue and power-budget admission
// ============================================================================

module jlb_sched_admit
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [NumDomains-1:0] ScanEnOneCycle = '1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // program control
    input  logic                                      prog_admit_start_p,
    input  logic        [  AxiAddrW-1:0]              prog_admit_base,
    input  logic                                      prog_admit_enable,
    input  logic                                      prog_admit_flush,
    output logic                                      admit_prog_last_p,
    output logic                                      admit_prog_desc_error,
    output logic                                      admit_prog_idle,
    // descriptor fetch
    output logic                                      admit_fetch_req_valid,
    output fetch_req_t                                admit_fetch_req,
    input  logic                                      fetch_admit_grant_p,
    input  logic                                      fetch_admit_beat_valid,
    input  fetch_beat_t                               fetch_admit_beat,
    // budget
    input  logic        [   BudgetW-1:0]              regs_admit_budget,
    // repair requests
    input  logic        [NumDomains-1:0]              repair_admit_want,
    input  logic        [NumDomains-1:0]              repair_admit_wait,
    input  logic        [NumDomains-1:0]              repair_admit_loaded,
    input  logic        [NumDomains-1:0]              regs_admit_repair_auto,
    input  logic        [   WeightW-1:0]              regs_admit_repair_weight,
    input  logic        [  AxiAddrW-1:0]              regs_admit_repair_base,
    input  logic                                      prog_admit_repair_block,
    // contexts and domains
    input  logic        [NumDomains-1:0]              ctx_admit_idle,
    input  logic        [NumDomains-1:0]              ctx_admit_weight_held,
    input  logic        [NumDomains-1:0][WeightW-1:0] ctx_admit_weight,
    input  logic        [NumDomains-1:0]              ep_admit_idle,
    input  logic        [NumDomains-1:0]              host_admit_idle,
    input  logic        [NumDomains-1:0]              dom_admit_pwr_on,
    input  logic                                      group_admit_idle,
    output logic        [NumDomains-1:0]              admit_ctx_start_p,
    output desc_t                                     admit_ctx_desc,
    output logic        [      TagW-1:0]              admit_ctx_tag,
    output logic                                      admit_ctx_repair,
    output logic                                      admit_ctx_group,
    output logic                                      admit_group_start_p,
    // skipped descriptors
    output logic                                      admit_report_valid,
    output logic        [   DomIdxW-1:0]              admit_report_domain,
    output verdict_e                                  admit_report_verdict,
    input  logic                                      report_admit_ready,
    output logic                                      admit_regs_launch_skip_p
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned SumW = BudgetW + 1;
  localparam int unsigned TotalW = WeightW + 2;
  localparam int unsigned HoldoffCycles = 3;

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  logic                       desc_active_q;
  logic                       desc_inflight_q;
  logic                       desc_discard_q;
  logic        [AxiAddrW-1:0] desc_addr_q;
  logic        [         1:0] queue_count_q;
  logic                       beat_take;
  logic                       beat_last;
  logic        [         2:0] beat_index_q;
  desc_t                      assembly_q;
  logic                       assembly_error_q;
  desc_word0_t                beat_word0;

  assign admit_fetch_req_valid    = prog_admit_enable && desc_active_q && !desc_inflight_q &&
                                    (queue_count_q < 2'(QueueDepth));
  assign admit_fetch_req.kind = FETCH_DESC;
  assign admit_fetch_req.addr = desc_addr_q;
  assign admit_fetch_req.beats_m1 = BeatsW'(DescBeats - 1);

  assign beat_take = fetch_admit_beat_valid && !desc_discard_q;
  assign beat_last = fetch_admit_beat_valid && fetch_admit_beat.last;
  assign beat_word0 = desc_word0_t'(fetch_admit_beat.data);

  always_ff @(posedge clk) begin
    if (beat_take) begin
      unique case (beat_index_q)
        3'd0:    assembly_q.word0 <= beat_word0;
        3'd1:    assembly_q.window_len <= fetch_admit_beat.data[WindowW-1:0];
        3'd2:    assembly_q.seed_addr <= fetch_admit_beat.data[AxiAddrW-1:0];
        3'd3:    assembly_q.golden_addr <= fetch_admit_beat.data[AxiAddrW-1:0];
        3'd4:    assembly_q.mask_addr <= fetch_admit_beat.data[AxiAddrW-1:0];
        3'd5:    assembly_q.chain_addr <= fetch_admit_beat.data[AxiAddrW-1:0];
        default: ;
      endcase
    end
  end

  logic queue_push;
  logic queue_pop;

  assign queue_push = beat_take && fetch_admit_beat.last && !prog_admit_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_active_q    <= 1'b0;
      desc_inflight_q  <= 1'b0;
      desc_discard_q   <= 1'b0;
      desc_addr_q      <= '0;
      beat_index_q     <= '0;
      assembly_error_q <= 1'b0;
    end else begin
      if (prog_admit_start_p) begin
        desc_active_q <= 1'b1;
        desc_addr_q   <= {prog_admit_base[AxiAddrW-1:6], 6'b0};
      end else if (prog_admit_flush) begin
        desc_active_q <= 1'b0;
      end else if (fetch_admit_grant_p) begin
        desc_addr_q <= desc_addr_q + AxiAddrW'(DescBytes);
      end else if (queue_push && (assembly_q.word0.last || assembly_error_q ||
                                  fetch_admit_beat.error)) begin
        desc_active_q <= 1'b0;
      end

      if (fetch_admit_grant_p) desc_inflight_q <= 1'b1;
      else if (beat_last) desc_inflight_q <= 1'b0;

      if (prog_admit_flush && desc_inflight_q && !beat_last) desc_discard_q <= 1'b1;
      else if (beat_last) desc_discard_q <= 1'b0;

      if (fetch_admit_beat_valid) begin
        beat_index_q <= fetch_admit_beat.last ? '0 : beat_index_q + 1'b1;
        assembly_error_q <= fetch_admit_beat.last ? 1'b0 :
                            (assembly_error_q || fetch_admit_beat.error);
      end
    end
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  desc_t              queue_mem_q    [QueueDepth];
  logic               queue_error_q  [QueueDepth];
  logic [TotalW-1:0]  queue_total_q  [QueueDepth];
  logic               queue_group_q  [QueueDepth];
  logic               queue_lone_q   [QueueDepth];
  logic               queue_launch_q [QueueDepth];
  logic               queue_wr_ptr_q;
  logic               queue_rd_ptr_q;
  desc_t              head;
  logic               head_error;
  logic [TotalW-1:0]  head_total;
  logic               head_group;
  logic               head_lone;
  logic               head_launch_bad;

  assign head       = queue_mem_q[queue_rd_ptr_q];
  assign head_error = queue_error_q[queue_rd_ptr_q];
  assign head_total = queue_total_q[queue_rd_ptr_q];
  assign head_group = queue_group_q[queue_rd_ptr_q];
  assign head_lone  = queue_lone_q[queue_rd_ptr_q];
  assign head_launch_bad = queue_launch_q[queue_rd_ptr_q];

  // Weight times members is taken while the descriptor is queued, as shifts
  // and one add, so the admission compare sees a register
  logic [           2:0] assembly_count;
  logic [TotalW-1:0]     assembly_total;
  logic [WeightW-1:0]    assembly_weight;

  assign assembly_weight = assembly_q.word0.weight;
  assign assembly_count  = 3'(assembly_q.word0.members[0]) + 3'(assembly_q.word0.members[1]) +
                           3'(assembly_q.word0.members[2]) + 3'(assembly_q.word0.members[3]);

  always_comb begin
    unique case (assembly_count)
      3'd2:    assembly_total = {1'b0, assembly_weight, 1'b0};
      3'd3:    assembly_total = {1'b0, assembly_weight, 1'b0} + TotalW'(assembly_weight);
      3'd4:    assembly_total = {assembly_weight, 2'b0};
      default: assembly_total = TotalW'(assembly_weight);
    endcase
  end

  // Launch rule, also taken while queued. LOS or a settle of 0 needs every
  // domain of the descriptor to have a one-cycle scan enable, and a MEMORY
  // descriptor must leave the launch and chain capture bits clear.
  logic [NumDomains-1:0] assembly_set;
  logic                  assembly_one_cycle;
  logic                  assembly_launch_bad;

  assign assembly_set = (assembly_count != '0) ? assembly_q.word0.members :
                                                 (NumDomains'(1) << assembly_q.word0.domain);
  assign assembly_one_cycle = assembly_q.word0.launch_shift || (assembly_q.word0.settle == '0);

  always_comb begin
    unique case (assembly_q.word0.kind)
      DESC_LOGIC:
      assembly_launch_bad = assembly_one_cycle && ((assembly_set & ~ScanEnOneCycle) != '0);
      DESC_MEMORY:
      assembly_launch_bad = assembly_q.word0.launch_shift || assembly_q.word0.chain_capture;
      default: assembly_launch_bad = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_mem_q[queue_wr_ptr_q]    <= assembly_q;
      queue_error_q[queue_wr_ptr_q]  <= assembly_error_q || fetch_admit_beat.error;
      queue_total_q[queue_wr_ptr_q]  <= assembly_total;
      queue_group_q[queue_wr_ptr_q]  <= (assembly_count >= 3'd2);
      queue_lone_q[queue_wr_ptr_q]   <= (assembly_count == 3'd1);
      queue_launch_q[queue_wr_ptr_q] <= assembly_launch_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= 1'b0;
      queue_rd_ptr_q <= 1'b0;
      queue_count_q  <= '0;
    end else if (prog_admit_start_p || prog_admit_flush) begin
      queue_wr_ptr_q <= 1'b0;
      queue_rd_ptr_q <= 1'b0;
      queue_count_q  <= '0;
    end else begin
      if (queue_push) queue_wr_ptr_q <= !queue_wr_ptr_q;
      if (queue_pop) queue_rd_ptr_q <= !queue_rd_ptr_q;
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  logic     [   SumW-1:0] weight_sum_q;
  logic     [        1:0] holdoff_q;
  logic                   head_valid;
  logic     [DomIdxW-1:0] head_domain;
  logic  [NumDomains-1:0] head_set;
  logic  [NumDomains-1:0] head_busy;
  logic  [NumDomains-1:0] report_mask_q;
  logic  [NumDomains-1:0] report_lowest;
  desc_mem_word0_t        head_mem;
  logic                   head_memory;
  logic                   head_bad_kind;
  logic                   head_logic_invalid;
  logic                   head_invalid;
  logic                   head_too_heavy;
  logic                   head_unpowered;
  logic                   head_repair_wait;
  logic                   head_unrepaired;
  logic                   head_fits;
  logic                   head_admit;
  logic                   head_skip;
  verdict_e               head_skip_verdict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_sum_q <= '0;
    end else begin
      weight_sum_q <= (ctx_admit_weight_held[0] ? SumW'(ctx_admit_weight[0]) : '0) +
                      (ctx_admit_weight_held[1] ? SumW'(ctx_admit_weight[1]) : '0) +
                      (ctx_admit_weight_held[2] ? SumW'(ctx_admit_weight[2]) : '0) +
                      (ctx_admit_weight_held[3] ? SumW'(ctx_admit_weight[3]) : '0);
    end
  end

  // Repairs first
  logic [NumDomains-1:0] repair_ready;
  logic                  repair_fits;
  logic                  repair_admit;
  logic [   DomIdxW-1:0] repair_domain;

  assign repair_fits = (weight_sum_q + SumW'(regs_admit_repair_weight)) <=
                       SumW'(regs_admit_budget);
  assign repair_ready = repair_admit_want & ctx_admit_idle & ep_admit_idle & host_admit_idle &
                        dom_admit_pwr_on;
  assign repair_admit = (repair_ready != '0) && repair_fits && (holdoff_q == '0) &&
                        !prog_admit_repair_block;

  always_comb begin
    unique casez (repair_ready)
      4'b???1: repair_domain = 2'd0;
      4'b??10: repair_domain = 2'd1;
      4'b?100: repair_domain = 2'd2;
      default: repair_domain = 2'd3;
    endcase
  end

  // Program head
  assign head_valid     = prog_admit_enable && !prog_admit_flush && (queue_count_q != '0) &&
                          !admit_report_valid && (holdoff_q == '0);
  assign head_domain = head.word0.domain;

  // Domains of the head, the member mask for a group or a lone member
  assign head_set  = (head_group || head_lone) ? head.word0.members :
                                                 (NumDomains'(1) << head_domain);
  assign head_busy = ~(ctx_admit_idle & ep_admit_idle & host_admit_idle);
  assign head_mem = desc_mem_word0_t'(head.word0);
  assign head_memory = (head.word0.kind == DESC_MEMORY);
  assign head_bad_kind = head.word0.kind[1];
  assign head_logic_invalid = (head.word0.pattern_count == '0) || (head.window_len == '0) ||
                              (head.word0.reseed_interval == '0);
  assign head_invalid = head_memory ? ((head_mem.mem_enable == '0) || (head_mem.bg_enable == '0)) :
                                      head_logic_invalid;
  // A group waits for any pending repair of a member, and a MEMORY group is
  // refused for a member that is unrepaired with no repair coming
  assign head_too_heavy = (BudgetW'(head_total) > regs_admit_budget);
  assign head_unpowered = ((head_set & ~dom_admit_pwr_on) != '0);
  assign head_repair_wait = head_group ? ((head_set & repair_admit_wait) != '0) :
                                         (head_memory && repair_admit_wait[head_domain]);
  assign head_unrepaired  = head_group ?
      (head_memory && ((head_set & regs_admit_repair_auto & ~repair_admit_loaded &
                        ~repair_admit_wait) != '0)) :
      (head_memory && regs_admit_repair_auto[head_domain] && !repair_admit_loaded[head_domain]);
  assign head_fits = (weight_sum_q + SumW'(head_total)) <= SumW'(regs_admit_budget);

  assign admit_prog_desc_error = head_valid && head_error;

  always_comb begin
    head_skip         = 1'b0;
    head_admit        = 1'b0;
    head_skip_verdict = VERDICT_ERROR;
    if (head_valid && !head_error) begin
      if (head_bad_kind || head_invalid || head_launch_bad || head_too_heavy || head_lone) begin
        head_skip = 1'b1;
      end else if (head_unpowered) begin
        head_skip         = 1'b1;
        head_skip_verdict = VERDICT_NOT_RUN;
      end else if (head_group && head_unrepaired) begin
        head_skip = 1'b1;
      end else if (head_repair_wait) begin
        head_admit = 1'b0;
      end else if (head_unrepaired) begin
        head_skip = 1'b1;
      end else begin
        head_admit = ((head_set & head_busy) == '0) && head_fits && !repair_admit &&
                     (group_admit_idle || !head_group);
      end
    end
  end

  assign queue_pop = head_skip || head_admit;

  assign admit_report_valid = (report_mask_q != '0);
  assign report_lowest      = report_mask_q & (~report_mask_q + 1'b1);

  always_comb begin
    unique casez (report_mask_q)
      4'b???1: admit_report_domain = 2'd0;
      4'b??10: admit_report_domain = 2'd1;
      4'b?100: admit_report_domain = 2'd2;
      default: admit_report_domain = 2'd3;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q                <= '0;
      admit_ctx_start_p        <= '0;
      admit_ctx_repair         <= 1'b0;
      admit_ctx_group          <= 1'b0;
      admit_group_start_p      <= 1'b0;
      admit_ctx_tag            <= TagW'(1);
      admit_prog_last_p        <= 1'b0;
      admit_regs_launch_skip_p <= 1'b0;
      report_mask_q            <= '0;
      admit_report_verdict     <= VERDICT_NONE;
    end else begin
      if (head_admit || repair_admit) holdoff_q <= 2'(HoldoffCycles);
      else if (holdoff_q != '0) holdoff_q <= holdoff_q - 1'b1;

      admit_ctx_start_p <= '0;
      if (repair_admit) admit_ctx_start_p[repair_domain] <= 1'b1;
      else if (head_admit) admit_ctx_start_p <= head_set;
      admit_ctx_repair    <= repair_admit;
      admit_ctx_group     <= !repair_admit && head_group;
      admit_group_start_p <= !repair_admit && head_admit && head_group;

      // Tag zero is the endpoint reset value, so it is never handed out
      if (admit_ctx_start_p != '0)
        admit_ctx_tag <= (admit_ctx_tag == '1) ? TagW'(1) : admit_ctx_tag + 1'b1;

      admit_prog_last_p <= queue_pop && head.word0.last;
      admit_regs_launch_skip_p <= head_skip && head_launch_bad;

      // A skipped group reports once per member, lowest first
      if (head_skip) begin
        report_mask_q        <= head_set;
        admit_report_verdict <= head_skip_verdict;
      end else if (report_admit_ready) begin
        report_mask_q <= report_mask_q & ~report_lowest;
      end
    end
  end

  // A repair session carries its weight and its table entry address in the
  // descriptor fields that a logic session uses for the same purposes. Both
  // candidates are registered whenever an admission can be made, and the
  // admission flag picks one after the flops, so the budget compare does not
  // steer the wide descriptor register.
  desc_t                 head_desc_q;
  logic [ WeightW-1:0]   repair_weight_q;
  logic [ DomIdxW-1:0]   repair_domain_q;
  logic [AxiAddrW-1:0]   repair_addr_q;

  always_ff @(posedge clk) begin
    if (holdoff_q == '0) begin
      head_desc_q     <= head;
      repair_weight_q <= regs_admit_repair_weight;
      repair_domain_q <= repair_domain;
      repair_addr_q   <= {regs_admit_repair_base[AxiAddrW-1:7] +
                          (AxiAddrW - 7)'(repair_domain), 7'b0};
    end
  end

  always_comb begin
    admit_ctx_desc = head_desc_q;
    if (admit_ctx_repair) begin
      admit_ctx_desc              = '0;
      admit_ctx_desc.word0.domain = repair_domain_q;
      admit_ctx_desc.word0.weight = repair_weight_q;
      admit_ctx_desc.seed_addr    = repair_addr_q;
    end
  end

  assign admit_prog_idle = !desc_inflight_q && !admit_report_valid;

  // Descriptors are 64-byte aligned and arrive on their own requester index
  logic unused_inputs;
  assign unused_inputs = ^{prog_admit_base[5:0], fetch_admit_beat.requester, fetch_admit_beat.kind,
                          regs_admit_repair_base[6:0], head_mem.reserved3, head_mem.members,
                          head_mem.reserved1, head_mem.reserved0, head_mem.weight, head_mem.last,
                          head_mem.reserved2, head_mem.kind, head_mem.domain};

endmodule
