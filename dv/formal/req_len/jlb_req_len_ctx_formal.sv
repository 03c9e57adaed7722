// ============================================================================
// jlb_req_len_ctx_formal.sv
// Formal harness for session context request lengths
// ============================================================================

module jlb_req_len_ctx_formal
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         admit_start_p,
    input desc_t                        admit_desc,
    input logic         [    TagW-1:0]  admit_tag,
    input logic                         admit_repair,
    input logic                         prog_abort,
    input logic         [TimeoutW-1:0]  handshake_timeout,
    input logic         [TimeoutW-1:0]  status_timeout,
    input logic                         start_hold,
    input logic                         fetch_grant_p,
    input logic                         fetch_beat_valid,
    input fetch_beat_t                  fetch_beat,
    input logic                         host_req_ready,
    input logic                         host_cpl_valid,
    input chan_cpl_t                    host_cpl,
    input logic                         host_status_valid,
    input status_word_t                 host_status,
    input logic                         host_idle,
    input logic                         ep_idle,
    input logic                         pwr_on,
    input logic                         fail_ready,
    input logic                         report_ready,
    input logic                         flags_ready
);

  // ==========================================================================
  // Reset in the first cycle, then at any time
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                            idle;
  logic                            weight_held;
  logic            [  WeightW-1:0] weight;
  logic                            setup_busy;
  logic                            fetch_req_valid;
  fetch_req_t                      fetch_req;
  logic                            host_req_valid;
  logic                            host_req_last;
  logic            [    RingW-1:0] host_req_data;
  logic                            ep_abort;
  logic                            fail_valid;
  fail_log_entry_t                 fail;
  logic            [NumChains-1:0] chain;
  logic                            report_valid;
  logic                            repair;
  logic                            report_repair;
  logic                            flags_valid;
  logic            [NumMemories-1:0] flags;
  verdict_e                        report_verdict;

  jlb_sched_ctx u_ctx (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .admit_ctx_start_p         (admit_start_p),
      .admit_ctx_desc            (admit_desc),
      .admit_ctx_tag             (admit_tag),
      .admit_ctx_repair          (admit_repair),
      .ctx_admit_idle            (idle),
      .ctx_admit_weight_held     (weight_held),
      .ctx_admit_weight          (weight),
      .ctx_sched_repair          (repair),
      .prog_ctx_abort            (prog_abort),
      .regs_ctx_handshake_timeout(handshake_timeout),
      .regs_ctx_status_timeout   (status_timeout),
      .ctx_sched_setup_busy      (setup_busy),
      .sched_ctx_start_hold      (start_hold),
      .ctx_fetch_req_valid       (fetch_req_valid),
      .ctx_fetch_req             (fetch_req),
      .fetch_ctx_grant_p         (fetch_grant_p),
      .fetch_ctx_beat_valid      (fetch_beat_valid),
      .fetch_ctx_beat            (fetch_beat),
      .ctx_host_req_valid        (host_req_valid),
      .ctx_host_req_last         (host_req_last),
      .ctx_host_req_data         (host_req_data),
      .host_ctx_req_ready        (host_req_ready),
      .host_ctx_cpl_valid        (host_cpl_valid),
      .host_ctx_cpl              (host_cpl),
      .host_ctx_status_valid     (host_status_valid),
      .host_ctx_status           (host_status),
      .host_ctx_idle             (host_idle),
      .ctx_ep_abort              (ep_abort),
      .ep_ctx_idle               (ep_idle),
      .dom_ctx_pwr_on            (pwr_on),
      .ctx_regs_fail_valid       (fail_valid),
      .ctx_regs_fail             (fail),
      .ctx_regs_chain            (chain),
      .regs_ctx_fail_ready       (fail_ready),
      .ctx_report_valid          (report_valid),
      .ctx_report_verdict        (report_verdict),
      .ctx_report_repair         (report_repair),
      .report_ctx_ready          (report_ready),
      .ctx_regs_mem_flags_valid  (flags_valid),
      .ctx_regs_mem_flags        (flags),
      .regs_ctx_mem_flags_ready  (flags_ready),
      .admit_ctx_group           (1'b0),
      .group_ctx_start_sent_p    (1'b0),
      .group_ctx_start_cpl_p     (1'b0),
      .group_ctx_error           (1'b0),
      .group_ctx_fetch_active    (1'b0),
      .group_ctx_fetch_hold      (1'b0),
      .group_ctx_seed_pop        (1'b0),
      .group_ctx_golden_pop      (1'b0),
      .ctx_group_member          (),
      .ctx_group_go_ready        (),
      .ctx_group_seeds_used      (),
      .ctx_group_goldens_used    (),
      .ctx_group_fetch_error     (),
      .ctx_group_seed_count      (),
      .ctx_group_seed_head       (),
      .ctx_group_golden_count    (),
      .ctx_group_golden_head     (),
      .ctx_group_mask_ready      (),
      .ctx_group_mask_words      (),
      .ctx_group_seeds_all_sent  (),
      .ctx_group_goldens_all_sent()
  );

  // ==========================================================================
  // Request channel
  // ==========================================================================

  jlb_req_len_mon u_mon (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(host_req_valid),
      .req_ready(host_req_ready),
      .req_last (host_req_last),
      .req_data (host_req_data)
  );

  logic unused_outputs;
  assign unused_outputs = ^{repair, report_repair, flags_valid, flags, idle, weight_held, weight, setup_busy, fetch_req_valid, fetch_req,
                            ep_abort, fail_valid, fail, chain, report_valid, report_verdict};

endmodule
