// ============================================================================
// jlb_sched_ctx.sv
// Per-domain session context
// ============================================================================

module jlb_sched_ctx
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic        [DomIdxW-1:0] DomainId         = '0,
    parameter int unsigned               GoldenWaitCycles = 20
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // admission
    input  logic                           admit_ctx_start_p,
    input  desc_t                          admit_ctx_desc,
    input  logic            [    TagW-1:0] admit_ctx_tag,
    input  logic                           admit_ctx_repair,
    input  logic                           admit_ctx_group,
    output logic                           ctx_admit_idle,
    output logic                           ctx_admit_weight_held,
    output logic            [ WeightW-1:0] ctx_admit_weight,
    output logic                           ctx_sched_repair,
    // program control and settings
    input  logic                           prog_ctx_abort,
    input  logic            [TimeoutW-1:0] regs_ctx_handshake_timeout,
    input  logic            [TimeoutW-1:0] regs_ctx_status_timeout,
    // start-up order between domains
    output logic                           ctx_sched_setup_busy,
    input  logic                           sched_ctx_start_hold,
    // memory fetch
    output logic                           ctx_fetch_req_valid,
    output fetch_req_t                     ctx_fetch_req,
    input  logic                           fetch_ctx_grant_p,
    input  logic                           fetch_ctx_beat_valid,
    input  fetch_beat_t                    fetch_ctx_beat,
    // request channel
    output logic                           ctx_host_req_valid,
    output logic                           ctx_host_req_last,
    output logic            [   RingW-1:0] ctx_host_req_data,
    input  logic                           host_ctx_req_ready,
    input  logic                           host_ctx_cpl_valid,
    input  chan_cpl_t                      host_ctx_cpl,
    input  logic                           host_ctx_status_valid,
    input  status_word_t                   host_ctx_status,
    input  logic                           host_ctx_idle,
    // endpoint and domain
    output logic                           ctx_ep_abort,
    input  logic                           ep_ctx_idle,
    input  logic                           dom_ctx_pwr_on,
    // fail log
    output logic                           ctx_regs_fail_valid,
    output fail_log_entry_t                ctx_regs_fail,
    output logic            [NumChains-1:0] ctx_regs_chain,
    input  logic                           regs_ctx_fail_ready,
    // session report
    output logic                           ctx_report_valid,
    output verdict_e                       ctx_report_verdict,
    output logic                           ctx_report_repair,
    input  logic                           report_ctx_ready,
    // memory fail flags
    output logic                           ctx_regs_mem_flags_valid,
    output logic            [NumMemories-1:0] ctx_regs_mem_flags,
    input  logic                           regs_ctx_mem_flags_ready,
    // group session
    input  logic                           group_ctx_start_sent_p,
    input  logic                           group_ctx_start_cpl_p,
    input  logic                           group_ctx_error,
    input  logic                           group_ctx_fetch_active,
    input  logic                           group_ctx_fetch_hold,
    input  logic                           group_ctx_seed_pop,
    input  logic                           group_ctx_golden_pop,
    output logic                           ctx_group_member,
    output logic                           ctx_group_go_ready,
    output logic            [         3:0] ctx_group_seeds_used,
    output logic            [         3:0] ctx_group_goldens_used,
    output logic                           ctx_group_fetch_error,
    output logic            [         3:0] ctx_group_seed_count,
    output seed_entry_t                    ctx_group_seed_head,
    output logic            [         3:0] ctx_group_golden_count,
    output logic            [   MisrW-1:0] ctx_group_golden_head,
    output logic                           ctx_group_mask_ready,
    output logic [StaticMaskWords-1:0][RingW-1:0] ctx_group_mask_words,
    output logic                           ctx_group_seeds_all_sent,
    output logic                           ctx_group_goldens_all_sent
);

  localparam int unsigned CplDepth = 8;
  localparam int unsigned CplCountW = 4;
  localparam int unsigned BeatIndexW = 5;
  localparam int unsigned UsedW = 4;

  typedef enum logic [3:0] {
    CTX_IDLE    = 4'd0,
    CTX_CFG     = 4'd1,
    CTX_MASK    = 4'd2,
    CTX_PRELOAD = 4'd3,
    CTX_START   = 4'd4,
    CTX_RUN     = 4'd5,
    CTX_FINISH  = 4'd6,
    CTX_ABORT   = 4'd7,
    CTX_REPORT  = 4'd8,
    CTX_SETTLE  = 4'd9,
    CTX_ENTRY   = 4'd10,
    CTX_LEN     = 4'd11
  } ctx_state_e;

  // ==========================================================================
  // Session state
  // ==========================================================================

  ctx_state_e                state_q;
  ctx_state_e                state_d;
  desc_t                     desc_q;
  logic       [    TagW-1:0] tag_q;
  logic       [TimeoutW-1:0] handshake_timeout_q;
  verdict_e                  verdict_q;
  logic                      session_active;
  logic                      session_error;
  logic                      ended_seen;
  verdict_e                  ended_verdict;

  sess_kind_e                kind_q;
  logic                      flags_pending_q;

  assign session_active = (state_q == CTX_ENTRY) || (state_q == CTX_CFG) ||
                          (state_q == CTX_MASK) || (state_q == CTX_PRELOAD) ||
                          (state_q == CTX_LEN) || (state_q == CTX_START) || (state_q == CTX_RUN);

  always_ff @(posedge clk) begin
    if (admit_ctx_start_p) begin
      desc_q              <= admit_ctx_desc;
      tag_q               <= admit_ctx_tag;
      handshake_timeout_q <= regs_ctx_handshake_timeout;
    end
  end

  // A member of a group session fetches and sends nothing for its setup
  logic member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) member_q <= 1'b0;
    else if (admit_ctx_start_p) member_q <= admit_ctx_group && !admit_ctx_repair;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_q <= KIND_LOGIC;
    else if (admit_ctx_start_p)
      kind_q <= admit_ctx_repair ? KIND_REPAIR :
                (admit_ctx_desc.word0.kind == DESC_MEMORY) ? KIND_MEMORY : KIND_LOGIC;
  end

  assign ctx_admit_idle        = (state_q == CTX_IDLE) && !flags_pending_q &&
                                 !group_ctx_fetch_hold;
  assign ctx_sched_setup_busy  = (state_q == CTX_CFG) || (state_q == CTX_MASK);
  assign ctx_admit_weight_held = session_active || (state_q == CTX_ABORT);
  assign ctx_admit_weight      = desc_q.word0.weight;
  assign ctx_sched_repair      = (kind_q == KIND_REPAIR) && (state_q != CTX_IDLE);

  // ==========================================================================
  // Table fetch and queues
  // ==========================================================================

  logic        [                3:0]            seed_count_q;
  seed_entry_t                                  seed_head;
  logic        [                3:0]            golden_count_q;
  logic        [          MisrW-1:0]            golden_head;
  logic                                         mask_ready;
  logic        [StaticMaskWords-1:0][RingW-1:0] mask_words_q;
  logic                                         seeds_all_sent;
  logic                                         goldens_all_sent;
  logic                                         bursts_idle;
  logic                                         seed_pop;
  logic                                         golden_pop;
  logic                                         entry_checked;
  logic                                         entry_ok;
  logic        [                 RepairLenW-1:0] entry_len_m1;
  logic                                         logic_session;
  logic                                         table_beat_error;
  chain_control_t                               drain_queue_chain;
  chain_status_t                                queue_drain_chain;

  // A chain table beat serves the fail log only, so its error is no table error
  assign logic_session    = (kind_q == KIND_LOGIC);
  assign table_beat_error = fetch_ctx_beat_valid && fetch_ctx_beat.error &&
                            (fetch_ctx_beat.kind != FETCH_CHAIN);

  jlb_sched_ctx_fetch u_fetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .admit_queue_start_p       (admit_ctx_start_p),
      .admit_queue_desc          (admit_ctx_desc),
      .ctx_queue_active          ((session_active && !member_q) || group_ctx_fetch_active),
      .ctx_queue_pattern_count   (logic_session ? desc_q.word0.pattern_count : '0),
      .ctx_queue_reseed_interval (desc_q.word0.reseed_interval),
      .ctx_queue_window_len      (desc_q.window_len),
      .ctx_queue_mask_addr       (logic_session ? desc_q.mask_addr : desc_q.seed_addr),
      .ctx_queue_repair          (kind_q == KIND_REPAIR),
      .ctx_queue_seed_pop        (seed_pop || group_ctx_seed_pop),
      .ctx_queue_golden_pop      (golden_pop || group_ctx_golden_pop),
      .drain_queue_chain         (drain_queue_chain),
      .queue_drain_chain         (queue_drain_chain),
      .host_queue_chain_rdata    (host_ctx_cpl.rdata),
      .queue_fetch_req_valid     (ctx_fetch_req_valid),
      .queue_fetch_req           (ctx_fetch_req),
      .fetch_queue_grant_p       (fetch_ctx_grant_p),
      .fetch_queue_beat_valid    (fetch_ctx_beat_valid),
      .fetch_queue_beat          (fetch_ctx_beat),
      .queue_ctx_seed_count      (seed_count_q),
      .queue_ctx_seed_head       (seed_head),
      .queue_ctx_golden_count    (golden_count_q),
      .queue_ctx_golden_head     (golden_head),
      .queue_ctx_mask_ready      (mask_ready),
      .queue_ctx_mask_words      (mask_words_q),
      .queue_ctx_seeds_all_sent  (seeds_all_sent),
      .queue_ctx_goldens_all_sent(goldens_all_sent),
      .queue_ctx_bursts_idle     (bursts_idle),
      .queue_ctx_entry_checked   (entry_checked),
      .queue_ctx_entry_ok        (entry_ok),
      .queue_ctx_entry_len_m1    (entry_len_m1)
  );

  assign ctx_group_seed_count       = seed_count_q;
  assign ctx_group_seed_head        = seed_head;
  assign ctx_group_golden_count     = golden_count_q;
  assign ctx_group_golden_head      = golden_head;
  assign ctx_group_mask_ready       = mask_ready;
  assign ctx_group_mask_words       = mask_words_q;
  assign ctx_group_seeds_all_sent   = seeds_all_sent;
  assign ctx_group_goldens_all_sent = goldens_all_sent;
  assign ctx_group_fetch_error      = table_beat_error && group_ctx_fetch_active;

  // ==========================================================================
  // Credits and status
  // ==========================================================================

  logic         [   UsedW-1:0] seeds_sent_q;
  logic         [   UsedW-1:0] goldens_sent_q;
  logic         [   UsedW-1:0] seeds_used_q;
  logic         [   UsedW-1:0] goldens_used_q;
  logic         [   UsedW-1:0] seeds_in_buffer;
  logic         [   UsedW-1:0] goldens_in_buffer;
  logic                        seed_credit;
  logic                        golden_credit;
  logic                        started_q;
  logic                        go_ready_q;
  logic                        start_cpl;
  logic                        status_trusted;
  logic                        status_in_valid;
  status_word_t                status_in;
  logic                        status_tagged;
  logic                        status_heard;
  logic                        start_sent_q;
  logic         [TimeoutW-1:0] status_timer_q;
  logic                        poll_due;
  logic                        poll_outstanding_q;
  logic         [         3:0] fail_count_q;
  logic                        fail_fresh_q;

  assign seeds_in_buffer   = seeds_sent_q - seeds_used_q;
  assign goldens_in_buffer = goldens_sent_q - goldens_used_q;
  assign seed_credit       = (seeds_in_buffer < UsedW'(SeedBufDepth));
  assign golden_credit     = (goldens_in_buffer < UsedW'(GoldenBufDepth));
  assign poll_due          = (status_timer_q >= regs_ctx_status_timeout) && !poll_outstanding_q;
  assign status_trusted    = started_q || start_cpl;
  assign ctx_group_go_ready     = go_ready_q;
  assign ctx_group_seeds_used   = seeds_used_q;
  assign ctx_group_goldens_used = goldens_used_q;
  assign status_tagged     = status_in_valid && status_trusted && (status_in.tag == tag_q);
  assign status_heard      = host_ctx_status_valid && start_sent_q &&
                             (host_ctx_status.tag == tag_q);
  assign ended_seen        = status_tagged && (status_in.state == SESS_ENDED);
  always_comb begin
    unique case (status_in.verdict)
      VERDICT_PASS, VERDICT_FAIL, VERDICT_ABORT: ended_verdict = status_in.verdict;
      default:                                   ended_verdict = VERDICT_ERROR;
    endcase
  end

  // ==========================================================================
  // Completions
  // ==========================================================================

  logic      [CplCountW-1:0] unused_cpl_count;
  logic                      cpl_owed;
  logic                      cpl_push;
  pkt_kind_e                 cpl_push_kind;
  logic      [          3:0] cpl_kind_bits;
  pkt_kind_e                 cpl_kind;
  logic                      cpl_not_full;
  logic                      cpl_full;
  logic                      cpl_bad;
  logic                      cpl_poll;

  // Completions arrive in request order, one per request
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
      .pop_ready (host_ctx_cpl_valid),
      .pop_data  (cpl_kind_bits),
      .count     (unused_cpl_count)
  );

  assign cpl_kind = pkt_kind_e'(cpl_kind_bits);
  assign cpl_full = !cpl_not_full;
  assign cpl_bad         = host_ctx_cpl_valid &&
                           (host_ctx_cpl.link_error || (host_ctx_cpl.code != RESP_OK));
  assign cpl_poll = host_ctx_cpl_valid && (cpl_kind == PKT_POLL);
  assign start_cpl = (host_ctx_cpl_valid && (cpl_kind == PKT_START) && !cpl_bad) ||
                     (member_q && group_ctx_start_cpl_p && (state_q == CTX_RUN));

  // Status word from STATUS, the START completion or a status poll. The STATUS
  // that retires START arrives before its completion and may be the only one
  // to report the first seed pops, so the held word is taken again then.
  always_comb begin
    status_in_valid = host_ctx_status_valid || start_cpl;
    status_in       = host_ctx_status;
    if (!status_in_valid && cpl_poll && !cpl_bad) begin
      status_in_valid = 1'b1;
      status_in       = status_word_t'(host_ctx_cpl.rdata[0]);
    end
  end

  // ==========================================================================
  // Fail FIFO drain
  // ==========================================================================

  logic                  fail_more_q;
  logic                  fail_pending;
  logic                  drain_idle;
  logic                  drain_chain_want;
  logic [           1:0] drain_chain_index;
  logic                  drain_remove_want;
  logic [FailIndexW-1:0] drain_fail_index;
  logic                  drain_removed_p;
  logic                  drain_more;

  assign fail_pending = dom_ctx_pwr_on && (fail_more_q || (fail_fresh_q && (fail_count_q != '0)));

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

  // Pushes allowed in the preload and run states
  always_comb begin
    push_seed_ok   = 1'b0;
    push_golden_ok = 1'b0;
    if (state_q == CTX_PRELOAD) begin
      push_seed_ok   = (seed_count_q != '0) && (seeds_sent_q < UsedW'(SeedBufDepth));
      push_golden_ok = (golden_count_q != '0) && (goldens_sent_q < UsedW'(GoldenBufDepth));
    end else if ((state_q == CTX_RUN) && !member_q) begin
      push_seed_ok   = (seed_count_q != '0) && seed_credit;
      push_golden_ok = (golden_count_q != '0) && golden_credit;
    end
  end

  // ==========================================================================
  // Golden pairing
  // ==========================================================================

  logic golden_wait;

  jlb_sched_pair #(
      .GoldenWaitCycles(GoldenWaitCycles)
  ) u_pair (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .admit_pair_start_p       (admit_ctx_start_p),
      .admit_pair_window_len    (admit_ctx_desc.window_len),
      .ctx_pair_chain_len_m1    (desc_q.word0.chain_len_m1),
      .ctx_pair_divider_m1      (desc_q.word0.divider_m1),
      .ctx_pair_reseed_interval (desc_q.word0.reseed_interval),
      .ctx_pair_window_len      (desc_q.window_len),
      .ctx_pair_running         (state_q == CTX_RUN),
      .ctx_pair_seed_ok         (push_seed_ok),
      .ctx_pair_golden_credit   (golden_credit),
      .ctx_pair_goldens_all_sent(goldens_all_sent),
      .ctx_pair_seed_pop        (seed_pop),
      .ctx_pair_golden_pop      (golden_pop),
      .pair_ctx_golden_wait     (golden_wait)
  );

  // Next packet
  always_comb begin
    pkt_start      = 1'b0;
    pkt_start_kind = PKT_CFG;
    if (tx_ready && !cpl_full) begin
      unique case (state_q)
        CTX_CFG: begin
          pkt_start      = 1'b1;
          pkt_start_kind = logic_session ? PKT_CFG : PKT_CFG2;
        end
        CTX_MASK: begin
          pkt_start = mask_ready;
          unique case (kind_q)
            KIND_MEMORY: pkt_start_kind = PKT_SETUP;
            KIND_REPAIR: pkt_start_kind = PKT_IMAGE;
            default:     pkt_start_kind = PKT_MASK;
          endcase
        end
        CTX_LEN: begin
          pkt_start      = 1'b1;
          pkt_start_kind = PKT_LEN;
        end
        CTX_PRELOAD: begin
          pkt_start = push_seed_ok || push_golden_ok;
          if (push_seed_ok && push_golden_ok) pkt_start_kind = PKT_SEED_GOLDEN;
          else if (push_seed_ok) pkt_start_kind = PKT_SEED;
          else pkt_start_kind = PKT_GOLDEN;
        end
        CTX_START: begin
          pkt_start      = !sched_ctx_start_hold;
          pkt_start_kind = PKT_START;
        end
        CTX_RUN, CTX_FINISH: begin
          if ((state_q == CTX_RUN) && (push_seed_ok || push_golden_ok)) begin
            pkt_start = !golden_wait;
            if (push_seed_ok && push_golden_ok) pkt_start_kind = PKT_SEED_GOLDEN;
            else if (push_seed_ok) pkt_start_kind = PKT_SEED;
            else pkt_start_kind = PKT_GOLDEN;
          end else if ((state_q == CTX_RUN) && poll_due) begin
            pkt_start      = 1'b1;
            pkt_start_kind = PKT_POLL;
          end else if (drain_idle && fail_pending) begin
            pkt_start      = 1'b1;
            pkt_start_kind = PKT_FAIL_READ;
          end else if (drain_chain_want) begin
            pkt_start      = 1'b1;
            pkt_start_kind = PKT_CHAIN_READ;
          end else if (drain_remove_want) begin
            pkt_start      = 1'b1;
            pkt_start_kind = PKT_FAIL_REMOVE;
          end
        end
        default: pkt_start = 1'b0;
      endcase
    end
  end

  assign cpl_push      = pkt_start;
  assign cpl_push_kind = pkt_start_kind;

  jlb_sched_ctx_pkt #(
      .DomainId(DomainId)
  ) u_pkt (
      .ctx_pkt_start_kind     (pkt_start_kind),
      .ctx_pkt_kind           (pkt_kind),
      .ctx_pkt_beat           (pkt_beat),
      .ctx_pkt_desc           (desc_q),
      .ctx_pkt_tag            (tag_q),
      .ctx_pkt_kind_session   (kind_q),
      .ctx_pkt_hs_timeout     (handshake_timeout_q),
      .ctx_pkt_seed_head      (seed_head),
      .ctx_pkt_golden_head    (golden_head),
      .ctx_pkt_mask_words     (mask_words_q),
      .ctx_pkt_entry_len_m1   (entry_len_m1),
      .ctx_pkt_fail_index     (drain_fail_index),
      .ctx_pkt_chain_index    (drain_chain_index),
      .pkt_ctx_start_cmd      (pkt_start_cmd),
      .pkt_ctx_start_payload  (pkt_start_payload),
      .pkt_ctx_beat_data      (beat_data)
  );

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
      .tx_host_req_valid   (ctx_host_req_valid),
      .tx_host_req_last    (ctx_host_req_last),
      .tx_host_req_data    (ctx_host_req_data),
      .host_tx_req_ready   (host_ctx_req_ready)
  );

  // ==========================================================================
  // Credit, status and fail request registers
  // ==========================================================================

  logic start_sent;
  assign start_sent = pkt_start && (pkt_start_kind == PKT_START);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_sent_q       <= '0;
      goldens_sent_q     <= '0;
      seeds_used_q       <= '0;
      goldens_used_q     <= '0;
      started_q          <= 1'b0;
      go_ready_q         <= 1'b0;
      status_timer_q     <= '0;
      poll_outstanding_q <= 1'b0;
      fail_count_q       <= '0;
      fail_fresh_q       <= 1'b0;
      fail_more_q        <= 1'b0;
    end else if (admit_ctx_start_p) begin
      seeds_sent_q       <= '0;
      goldens_sent_q     <= '0;
      seeds_used_q       <= '0;
      goldens_used_q     <= '0;
      started_q          <= 1'b0;
      go_ready_q         <= 1'b0;
      status_timer_q     <= '0;
      poll_outstanding_q <= 1'b0;
      fail_count_q       <= '0;
      fail_fresh_q       <= 1'b0;
      fail_more_q        <= 1'b0;
    end else begin
      if (seed_pop) seeds_sent_q <= seeds_sent_q + 1'b1;
      if (golden_pop) goldens_sent_q <= goldens_sent_q + 1'b1;
      // Status words are trusted from the START completion on. The word held
      // then and every later one left the endpoint after START was applied,
      // so a stale word can never carry a reused tag into the verdict.
      if (start_cpl) started_q <= 1'b1;

      // status timer runs only while a verdict is awaited
      if (status_tagged || status_heard || start_sent ||
          (pkt_start && (pkt_start_kind == PKT_POLL)))
        status_timer_q <= '0;
      else if ((state_q == CTX_RUN) && (status_timer_q != '1))
        status_timer_q <= status_timer_q + 1'b1;

      if (pkt_start && (pkt_start_kind == PKT_POLL)) poll_outstanding_q <= 1'b1;
      else if (cpl_poll) poll_outstanding_q <= 1'b0;

      if (status_tagged && (state_q == CTX_RUN)) begin
        seeds_used_q   <= status_in.seeds_used_low;
        goldens_used_q <= status_in.goldens_used_low;
      end

      if (status_tagged && (state_q == CTX_RUN) && (status_in.state != SESS_IDLE) &&
          (status_in.state != SESS_ISOLATE))
        go_ready_q <= 1'b1;

      if (pkt_start && (pkt_start_kind == PKT_FAIL_READ)) begin
        fail_fresh_q <= 1'b0;
        fail_more_q  <= 1'b0;
      end else if (status_tagged) begin
        fail_fresh_q <= 1'b1;
        fail_count_q <= status_in.fail_count;
      end

      if (drain_removed_p) fail_more_q <= drain_more;
    end
  end

  // A tagged word that arrives between START and its completion is not
  // trusted, but it still restarts the status timer, so that no poll leaves
  // within STATUS_TIMEOUT cycles of it. A member takes the group START.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_sent_q <= 1'b0;
    else if (admit_ctx_start_p) start_sent_q <= 1'b0;
    else if (start_sent || (member_q && group_ctx_start_sent_p)) start_sent_q <= 1'b1;
  end

  // ==========================================================================
  // Fail drain
  // ==========================================================================

  logic drain_stop;

  // The drain stops on a program abort, also after ENDED, and from the cycle
  // after any other cause of the abort path, when the context has left RUN
  assign drain_stop = prog_ctx_abort || ((state_q != CTX_RUN) && (state_q != CTX_FINISH));

  jlb_sched_drain #(
      .DomainId(DomainId)
  ) u_drain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .admit_drain_start_p  (admit_ctx_start_p),
      .ctx_drain_table_addr (desc_q.chain_addr),
      .ctx_drain_stop       (drain_stop),
      .ctx_drain_sent_p     (pkt_start),
      .ctx_drain_sent_kind  (pkt_start_kind),
      .drain_ctx_idle       (drain_idle),
      .drain_ctx_chain_want (drain_chain_want),
      .drain_ctx_chain_index(drain_chain_index),
      .drain_ctx_remove_want(drain_remove_want),
      .drain_ctx_fail_index (drain_fail_index),
      .drain_ctx_removed_p  (drain_removed_p),
      .drain_ctx_more       (drain_more),
      .host_drain_cpl_valid (host_ctx_cpl_valid),
      .host_drain_cpl       (host_ctx_cpl),
      .ctx_drain_cpl_kind   (cpl_kind),
      .ctx_drain_cpl_bad    (cpl_bad),
      .drain_queue_chain    (drain_queue_chain),
      .queue_drain_chain    (queue_drain_chain),
      .drain_regs_fail_valid(ctx_regs_fail_valid),
      .drain_regs_fail      (ctx_regs_fail),
      .regs_drain_fail_ready(regs_ctx_fail_ready)
  );

  assign ctx_regs_chain = mask_words_q;

  // ==========================================================================
  // Session sequence
  // ==========================================================================

  logic abort_done;
  logic preload_done;
  logic settle_done;
  logic finish_done;

  assign session_error = cpl_bad || (table_beat_error && !member_q) || !dom_ctx_pwr_on ||
                         (member_q && group_ctx_error);
  assign abort_done    = channel_idle && host_ctx_idle && ep_ctx_idle;
  assign preload_done  = ((seeds_sent_q >= UsedW'(SeedBufDepth)) || seeds_all_sent) &&
                         ((goldens_sent_q >= UsedW'(GoldenBufDepth)) || goldens_all_sent);
  assign settle_done = channel_idle && bursts_idle;
  assign finish_done = drain_idle && (!fail_pending || prog_ctx_abort);

  // A member drops out of the group in the cycle its ENDED or own channel
  // error arrives, so the group context forms no request naming it from then
  // on. A power loss is left out because the group context fails on it.
  assign ctx_group_member = member_q && session_active && !ended_seen && !cpl_bad;

  // A repair entry that fails its check, or a session stopped before the entry
  // was checked, ends with nothing sent, so it needs no abort line
  logic entry_stop;
  assign entry_stop = (state_q == CTX_ENTRY) &&
                      (prog_ctx_abort || session_error || (entry_checked && !entry_ok));

  always_comb begin
    state_d = state_q;
    if (entry_stop) begin
      state_d = CTX_REPORT;
    end else if (session_active && (prog_ctx_abort || session_error)) begin
      state_d = CTX_ABORT;
    end else begin
      unique case (state_q)
        CTX_IDLE: begin
          if (admit_ctx_start_p) begin
            if (admit_ctx_repair) state_d = CTX_ENTRY;
            else if (admit_ctx_group) state_d = CTX_RUN;
            else state_d = CTX_CFG;
          end
        end
        CTX_ENTRY:   if (entry_checked) state_d = CTX_CFG;
        CTX_CFG:     if (pkt_start) state_d = CTX_MASK;
        CTX_MASK: begin
          if (pkt_start) begin
            unique case (kind_q)
              KIND_MEMORY: state_d = CTX_START;
              KIND_REPAIR: state_d = CTX_LEN;
              default:     state_d = CTX_PRELOAD;
            endcase
          end
        end
        CTX_LEN:     if (pkt_start) state_d = CTX_START;
        CTX_PRELOAD: if (preload_done && !pkt_active) state_d = CTX_START;
        CTX_START:   if (pkt_start) state_d = CTX_RUN;
        CTX_RUN:     if (ended_seen) state_d = CTX_FINISH;
        CTX_FINISH:  if (finish_done) state_d = CTX_REPORT;
        CTX_ABORT:   if (abort_done) state_d = CTX_REPORT;
        CTX_REPORT:  if (report_ctx_ready) state_d = CTX_SETTLE;
        CTX_SETTLE:  if (settle_done && !group_ctx_fetch_hold) state_d = CTX_IDLE;
        default:     state_d = CTX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CTX_IDLE;
      verdict_q    <= VERDICT_NONE;
      ctx_ep_abort <= 1'b0;
    end else begin
      state_q      <= state_d;
      ctx_ep_abort <= (state_d == CTX_ABORT);
      if (admit_ctx_start_p) begin
        verdict_q <= VERDICT_NONE;
      end else if (session_active && (prog_ctx_abort || session_error)) begin
        verdict_q <= prog_ctx_abort && !session_error ? VERDICT_ABORT : VERDICT_ERROR;
      end else if (entry_stop) begin
        verdict_q <= VERDICT_ERROR;
      end else if ((state_q == CTX_RUN) && ended_seen) begin
        verdict_q <= ended_verdict;
      end
    end
  end

  assign ctx_report_valid   = (state_q == CTX_REPORT);
  assign ctx_report_verdict = verdict_q;
  assign ctx_report_repair  = (kind_q == KIND_REPAIR);

  // ==========================================================================
  // Memory fail flags
  // ==========================================================================

  // The flags of the first tagged ENDED word go to the registers whatever the
  // verdict, because a power loss or an abort can meet that word on its way in
  logic                   flags_take;
  logic                   flags_taken_q;
  logic [NumMemories-1:0] flags_q;

  assign flags_take = ended_seen && (kind_q == KIND_MEMORY) && !flags_taken_q &&
                      !admit_ctx_start_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_taken_q   <= 1'b0;
      flags_pending_q <= 1'b0;
    end else if (admit_ctx_start_p) begin
      flags_taken_q   <= 1'b0;
      flags_pending_q <= 1'b0;
    end else if (flags_take) begin
      flags_taken_q   <= 1'b1;
      flags_pending_q <= 1'b1;
    end else if (regs_ctx_mem_flags_ready) begin
      flags_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flags_take) flags_q <= {status_in.goldens_used_low, status_in.seeds_used_low};
  end

  assign ctx_regs_mem_flags_valid = flags_pending_q;
  assign ctx_regs_mem_flags       = flags_q;

  // Table addresses are taken into the fetch pointers at admission
  logic unused_inputs;
  assign unused_inputs = ^{desc_q.seed_addr, desc_q.golden_addr, fetch_ctx_beat.requester,
                           host_ctx_cpl.op, status_in.in_function,
                           status_in.fail_overflow, status_in.windows_failed_low};

endmodule
