// ============================================================================
// jlb_sched_group.sv
// Group session context on the group channel
// ============================================================================

module jlb_sched_group
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter int unsigned GoldenWaitCycles = 20
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // admission
    input  logic                                           admit_group_start_p,
    input  desc_t                                          admit_group_desc,
    input  logic          [           TagW-1:0]            admit_group_tag,
    output logic                                           group_admit_idle,
    // program control and settings
    input  logic                                           prog_group_abort,
    input  logic          [       TimeoutW-1:0]            regs_group_handshake_timeout,
    // start-up order between domains
    output logic                                           group_sched_setup_busy,
    input  logic                                           sched_group_start_hold,
    // queues of the lowest member
    output logic          [        DomIdxW-1:0]            group_lead,
    output logic                                           group_lead_fetch_active,
    output logic                                           group_lead_fetch_hold,
    output logic                                           group_lead_seed_pop,
    output logic                                           group_lead_golden_pop,
    input  logic          [                3:0]            lead_group_seed_count,
    input  seed_entry_t                                    lead_group_seed_head,
    input  logic          [                3:0]            lead_group_golden_count,
    input  logic          [          MisrW-1:0]            lead_group_golden_head,
    input  logic                                           lead_group_mask_ready,
    input  logic          [StaticMaskWords-1:0][RingW-1:0] lead_group_mask_words,
    input  logic                                           lead_group_seeds_all_sent,
    input  logic                                           lead_group_goldens_all_sent,
    input  logic                                           lead_group_fetch_error,
    // member contexts
    input  logic          [     NumDomains-1:0]            ctx_group_member,
    input  logic          [     NumDomains-1:0]            ctx_group_go_ready,
    input  logic          [     NumDomains-1:0][      3:0] ctx_group_seeds_used,
    input  logic          [     NumDomains-1:0][      3:0] ctx_group_goldens_used,
    output logic          [     NumDomains-1:0]            group_ctx_start_sent,
    output logic                                           group_ctx_start_cpl_p,
    output logic                                           group_ctx_error,
    input  logic          [     NumDomains-1:0]            dom_group_pwr_on,
    // group channel
    output logic                                           group_host_req_valid,
    output logic                                           group_host_req_last,
    output logic          [          RingW-1:0]            group_host_req_data,
    input  logic                                           host_group_req_ready,
    input  logic                                           host_group_cpl_valid,
    input  chan_cpl_t                                      host_group_cpl,
    input  logic                                           host_sched_group_idle,
    // register block
    output group_status_t                                  group_regs_status
);

  localparam int unsigned CplDepth = 8;
  localparam int unsigned CplCountW = 4;
  localparam int unsigned BeatIndexW = 5;
  localparam int unsigned UsedW = 4;

  typedef enum logic [3:0] {
    GRP_IDLE    = 4'd0,
    GRP_CFG     = 4'd1,
    GRP_MASK    = 4'd2,
    GRP_PRELOAD = 4'd3,
    GRP_START   = 4'd4,
    GRP_GO      = 4'd5,
    GRP_RUN     = 4'd6,
    GRP_DRAIN   = 4'd7,
    GRP_ABORT   = 4'd8
  } grp_state_e;

  // ==========================================================================
  // Session registers
  // ==========================================================================

  grp_state_e                       state_q;
  grp_state_e                       state_d;
  desc_t                            desc_q;
  logic            [      TagW-1:0] tag_q;
  logic            [  TimeoutW-1:0] handshake_timeout_q;
  logic                             memory_q;
  logic            [NumDomains-1:0] members_q;
  logic            [NumDomains-1:0] left_q;
  logic            [NumDomains-1:0] in_group;
  logic            [NumDomains-1:0] members_leaving;
  logic            [   DomIdxW-1:0] lead_q;
  logic                             session_active;

  assign in_group = members_q & ~left_q;
  assign members_leaving = in_group & ~ctx_group_member;
  assign session_active = (state_q == GRP_CFG) || (state_q == GRP_MASK) ||
                          (state_q == GRP_PRELOAD) || (state_q == GRP_START) ||
                          (state_q == GRP_GO) || (state_q == GRP_RUN);

  always_ff @(posedge clk) begin
    if (admit_group_start_p) begin
      desc_q              <= admit_group_desc;
      handshake_timeout_q <= regs_group_handshake_timeout;
    end
  end

  // Lowest member, whose context lends its queues to the group
  logic [DomIdxW-1:0] admit_lead;

  always_comb begin
    unique casez (admit_group_desc.word0.members)
      4'b???1: admit_lead = 2'd0;
      4'b??10: admit_lead = 2'd1;
      4'b?100: admit_lead = 2'd2;
      default: admit_lead = 2'd3;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q     <= '0;
      memory_q  <= 1'b0;
      members_q <= '0;
      left_q    <= '0;
      lead_q    <= '0;
    end else if (admit_group_start_p) begin
      tag_q     <= admit_group_tag;
      memory_q  <= (admit_group_desc.word0.kind == DESC_MEMORY);
      members_q <= admit_group_desc.word0.members;
      left_q    <= '0;
      lead_q    <= admit_lead;
    end else if (state_q == GRP_IDLE) begin
      left_q <= members_q;
    end else begin
      left_q <= left_q | (members_q & ~ctx_group_member);
    end
  end

  assign group_lead              = lead_q;
  assign group_lead_fetch_active = session_active;
  assign group_lead_fetch_hold   = (state_q != GRP_IDLE);
  assign group_admit_idle        = (state_q == GRP_IDLE);
  assign group_sched_setup_busy  = (state_q == GRP_CFG) || (state_q == GRP_MASK);

  // ==========================================================================
  // Credits of the slowest member
  // ==========================================================================

  logic [UsedW-1:0] seeds_sent_q;
  logic [UsedW-1:0] goldens_sent_q;
  logic             seed_credit;
  logic             golden_credit;
  logic             go_ready;

  // An entry is free when it is free at every member still in the group
  always_comb begin
    seed_credit   = 1'b1;
    golden_credit = 1'b1;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (in_group[d]) begin
        if ((seeds_sent_q - ctx_group_seeds_used[d]) >= UsedW'(SeedBufDepth)) seed_credit = 1'b0;
        if ((goldens_sent_q - ctx_group_goldens_used[d]) >= UsedW'(GoldenBufDepth))
          golden_credit = 1'b0;
      end
    end
  end

  assign go_ready = (in_group != '0) && ((in_group & ~ctx_group_go_ready) == '0);

  // ==========================================================================
  // Completions and errors
  // ==========================================================================

  logic                       cpl_push;
  pkt_kind_e                 cpl_push_kind;
  logic                       cpl_not_full;
  logic                       cpl_owed;
  logic       [          3:0] cpl_kind_bits;
  logic       [CplCountW-1:0] unused_cpl_count;
  logic                       cpl_bad;
  logic                       group_error;

  jlb_fifo #(
      .Width(4),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cpl_push),
      .push_ready(cpl_not_full),
      .push_data (cpl_push_kind),
      .pop_valid (cpl_owed),
      .pop_ready (host_group_cpl_valid),
      .pop_data  (cpl_kind_bits),
      .count     (unused_cpl_count)
  );

  assign cpl_bad = host_group_cpl_valid &&
                   (host_group_cpl.link_error || (host_group_cpl.code != RESP_OK));

  // A power loss of a member that has left the group is its own affair
  assign group_error = session_active &&
                       (cpl_bad || lead_group_fetch_error ||
                        ((in_group & ~dom_group_pwr_on) != '0));

  assign group_ctx_error = group_error;
  assign group_ctx_start_cpl_p = host_group_cpl_valid && !cpl_bad &&
                                 (pkt_kind_e'(cpl_kind_bits) == PKT_START);

  // ==========================================================================
  // Request sender
  // ==========================================================================

  logic                       tx_ready;
  logic                       pkt_active;
  logic                       channel_idle;
  pkt_kind_e                  pkt_kind;
  logic      [BeatIndexW-1:0] pkt_beat;
  logic                       pkt_start;
  pkt_kind_e                  pkt_start_kind;
  chan_cmd_t                  pkt_start_cmd;
  logic      [BeatIndexW-1:0] pkt_start_payload;
  logic      [     RingW-1:0] beat_data;
  logic                       push_seed_ok;
  logic                       push_golden_ok;
  logic                       golden_wait;
  logic                       seed_pop;
  logic                       golden_pop;
  logic                       preload_done;

  always_comb begin
    push_seed_ok   = 1'b0;
    push_golden_ok = 1'b0;
    if (state_q == GRP_PRELOAD) begin
      push_seed_ok = (lead_group_seed_count != '0) && (seeds_sent_q < UsedW'(SeedBufDepth));
      push_golden_ok = (lead_group_golden_count != '0) && (goldens_sent_q < UsedW'(GoldenBufDepth));
    end else if (state_q == GRP_RUN) begin
      push_seed_ok   = (lead_group_seed_count != '0) && seed_credit;
      push_golden_ok = (lead_group_golden_count != '0) && golden_credit;
    end
  end

  assign preload_done = ((seeds_sent_q >= UsedW'(SeedBufDepth)) || lead_group_seeds_all_sent) &&
                        ((goldens_sent_q >= UsedW'(GoldenBufDepth)) ||
                         lead_group_goldens_all_sent);

  jlb_sched_pair #(
      .GoldenWaitCycles(GoldenWaitCycles)
  ) u_pair (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .admit_pair_start_p       (admit_group_start_p),
      .admit_pair_window_len    (admit_group_desc.window_len),
      .ctx_pair_chain_len_m1    (desc_q.word0.chain_len_m1),
      .ctx_pair_divider_m1      (desc_q.word0.divider_m1),
      .ctx_pair_reseed_interval (desc_q.word0.reseed_interval),
      .ctx_pair_window_len      (desc_q.window_len),
      .ctx_pair_running         (state_q == GRP_RUN),
      .ctx_pair_seed_ok         (push_seed_ok),
      .ctx_pair_golden_credit   (golden_credit),
      .ctx_pair_goldens_all_sent(lead_group_goldens_all_sent),
      .ctx_pair_seed_pop        (seed_pop),
      .ctx_pair_golden_pop      (golden_pop),
      .pair_ctx_golden_wait     (golden_wait)
  );

  // Next packet
  always_comb begin
    pkt_start      = 1'b0;
    pkt_start_kind = PKT_CFG;
    // An abort or a group error in the cycle of the GO condition wins. No
    // request is formed in the cycle a member leaves, because in_group still
    // names it then, so the request follows a cycle later without it.
    if (tx_ready && cpl_not_full && (in_group != '0) && (members_leaving == '0) &&
        !prog_group_abort && !group_error) begin
      unique case (state_q)
        GRP_CFG: begin
          pkt_start      = 1'b1;
          pkt_start_kind = memory_q ? PKT_CFG2 : PKT_CFG;
        end
        GRP_MASK: begin
          pkt_start      = lead_group_mask_ready;
          pkt_start_kind = memory_q ? PKT_SETUP : PKT_MASK;
        end
        GRP_PRELOAD, GRP_RUN: begin
          pkt_start = (push_seed_ok || push_golden_ok) && !golden_wait;
          if (push_seed_ok && push_golden_ok) pkt_start_kind = PKT_SEED_GOLDEN;
          else if (push_seed_ok) pkt_start_kind = PKT_SEED;
          else pkt_start_kind = PKT_GOLDEN;
        end
        GRP_START: begin
          pkt_start      = !sched_group_start_hold;
          pkt_start_kind = PKT_START;
        end
        GRP_GO: begin
          pkt_start      = go_ready;
          pkt_start_kind = PKT_GO;
        end
        default: pkt_start = 1'b0;
      endcase
    end
  end

  assign cpl_push      = pkt_start;
  assign cpl_push_kind = pkt_start_kind;

  // START to the member contexts, in the cycle its command beat is shown
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_ctx_start_sent <= '0;
    else group_ctx_start_sent <= (pkt_start && (pkt_start_kind == PKT_START)) ? in_group : '0;
  end

  // Request beats, addressed to the members still in the group
  chan_cmd_t pkt_unit_cmd;

  jlb_sched_ctx_pkt u_pkt (
      .ctx_pkt_start_kind   (pkt_start_kind),
      .ctx_pkt_kind         (pkt_kind),
      .ctx_pkt_beat         (pkt_beat),
      .ctx_pkt_desc         (desc_q),
      .ctx_pkt_tag          (tag_q),
      .ctx_pkt_kind_session (memory_q ? KIND_MEMORY : KIND_LOGIC),
      .ctx_pkt_hs_timeout   (handshake_timeout_q),
      .ctx_pkt_seed_head    (lead_group_seed_head),
      .ctx_pkt_golden_head  (lead_group_golden_head),
      .ctx_pkt_mask_words   (lead_group_mask_words),
      .ctx_pkt_entry_len_m1 ('0),
      .ctx_pkt_fail_index   ('0),
      .ctx_pkt_chain_index  ('0),
      .pkt_ctx_start_cmd    (pkt_unit_cmd),
      .pkt_ctx_start_payload(pkt_start_payload),
      .pkt_ctx_beat_data    (beat_data)
  );

  always_comb begin
    pkt_start_cmd     = pkt_unit_cmd;
    pkt_start_cmd.dst = NodeW'(in_group);
  end

  jlb_sched_beat_tx u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_tx_start        (pkt_start),
      .ctx_tx_start_kind   (pkt_start_kind),
      .ctx_tx_start_cmd    (pkt_start_cmd),
      .ctx_tx_start_payload(pkt_start_payload),
      .ctx_tx_beat_data    (beat_data),
      .ctx_tx_cpl_owed     (cpl_owed),
      .tx_ctx_ready        (tx_ready),
      .tx_ctx_idle         (channel_idle),
      .tx_ctx_active       (pkt_active),
      .tx_ctx_kind         (pkt_kind),
      .tx_ctx_beat         (pkt_beat),
      .tx_ctx_seed_pop     (seed_pop),
      .tx_ctx_golden_pop   (golden_pop),
      .tx_host_req_valid   (group_host_req_valid),
      .tx_host_req_last    (group_host_req_last),
      .tx_host_req_data    (group_host_req_data),
      .host_tx_req_ready   (host_group_req_ready)
  );

  assign group_lead_seed_pop   = seed_pop;
  assign group_lead_golden_pop = golden_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_sent_q   <= '0;
      goldens_sent_q <= '0;
    end else if (admit_group_start_p) begin
      seeds_sent_q   <= '0;
      goldens_sent_q <= '0;
    end else begin
      if (seed_pop) seeds_sent_q <= seeds_sent_q + 1'b1;
      if (golden_pop) goldens_sent_q <= goldens_sent_q + 1'b1;
    end
  end

  // ==========================================================================
  // Session sequence
  // ==========================================================================

  logic channel_done;

  assign channel_done = channel_idle && host_sched_group_idle;

  always_comb begin
    state_d = state_q;
    if (session_active && (prog_group_abort || group_error)) begin
      state_d = GRP_ABORT;
    end else if (session_active && (in_group == '0)) begin
      state_d = GRP_DRAIN;
    end else begin
      unique case (state_q)
        GRP_IDLE:             if (admit_group_start_p) state_d = GRP_CFG;
        GRP_CFG:              if (pkt_start) state_d = GRP_MASK;
        GRP_MASK:             if (pkt_start) state_d = memory_q ? GRP_START : GRP_PRELOAD;
        GRP_PRELOAD:          if (preload_done && !pkt_active) state_d = GRP_START;
        GRP_START:            if (pkt_start) state_d = GRP_GO;
        GRP_GO:               if (pkt_start) state_d = GRP_RUN;
        GRP_RUN:              ;
        GRP_DRAIN, GRP_ABORT: if (channel_done) state_d = GRP_IDLE;
        default:              state_d = GRP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= GRP_IDLE;
    else state_q <= state_d;
  end

  // ==========================================================================
  // Register view
  // ==========================================================================

  always_comb begin
    group_regs_status          = '0;
    group_regs_status.active   = (state_q != GRP_IDLE);
    group_regs_status.members  = members_q;
    group_regs_status.in_group = (state_q == GRP_IDLE) ? '0 : in_group;
    group_regs_status.tag      = tag_q;
    unique case (state_q)
      GRP_IDLE:                                  group_regs_status.state = GROUP_IDLE;
      GRP_CFG, GRP_MASK, GRP_PRELOAD, GRP_START: group_regs_status.state = GROUP_SETUP;
      GRP_GO:                                    group_regs_status.state = GROUP_GO_WAIT;
      GRP_RUN, GRP_DRAIN:                        group_regs_status.state = GROUP_RUN;
      default:                                   group_regs_status.state = GROUP_ABORT;
    endcase
  end

  // Only the fields of a group session are used
  logic unused_inputs;
  assign unused_inputs = ^{desc_q.seed_addr, desc_q.golden_addr, desc_q.mask_addr,
                           desc_q.chain_addr, desc_q.word0.domain, desc_q.word0.last,
                           desc_q.word0.weight, desc_q.word0.kind, desc_q.word0.members,
                           desc_q.word0.reserved1, desc_q.word0.reserved2,
                           host_group_cpl.op, host_group_cpl.rdata, unused_cpl_count,
                           admit_group_desc};

endmodule
