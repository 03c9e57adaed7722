// ============================================================================
// jlb_ep.sv
// Domain endpoint: link, registers and session control
// ============================================================================

module jlb_ep
  import jlb_pkg::*;
#(
    parameter logic [NodeW-1:0] DomainId       = '0,
    parameter logic             ScanEnOneCycle = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ep_rst_n,
    input  ring_flit_t                           node_ep_rx_flit,
    output ring_flit_t                           ep_node_tx_flit,
    input  logic                                 node_ep_tx_ready,
    input  logic                                 sched_ep_abort,
    output logic                                 ep_sched_idle,
    // datapath
    output session_cfg_t                         ep_dp_cfg,
    output logic                                 ep_seq_start_p,
    output logic                                 ep_seq_abort,
    output logic                                 ep_dp_seed_valid,
    output seed_entry_t                          ep_dp_seed,
    input  logic                                 seq_ep_seed_pop_p,
    input  logic                                 seq_ep_busy,
    input  logic                                 seq_ep_done_p,
    input  logic                                 seq_ep_pattern_p,
    input  logic            [      PatternW-1:0] seq_ep_patterns_done,
    input  logic                                 seq_ep_stall,
    output logic                                 ep_cmp_golden_valid,
    output logic            [         MisrW-1:0] ep_cmp_golden,
    input  logic                                 cmp_ep_golden_pop_p,
    input  logic                                 cmp_ep_compare_p,
    input  logic                                 cmp_ep_compare_fail,
    input  logic                                 cmp_ep_idle,
    input  logic            [       WindowW-1:0] cmp_ep_windows_done,
    input  logic            [       WindowW-1:0] cmp_ep_windows_failed,
    input  logic                                 cmp_ep_fail_valid,
    input  fail_entry_t                          cmp_ep_fail_head,
    input  logic            [    FailIndexW-1:0] cmp_ep_fail_head_index,
    input  logic            [    FailCountW-1:0] cmp_ep_fail_count,
    input  logic                                 cmp_ep_fail_overflow,
    input  logic                                 cmp_ep_fail_head_chain,
    input  logic            [     NumChains-1:0] cmp_ep_chain_head,
    input  logic            [   ChainCountW-1:0] cmp_ep_chain_count,
    input  logic            [         MisrW-1:0] cmp_ep_snapshot,
    output logic                                 ep_cmp_fail_remove_p,
    output logic            [    FailIndexW-1:0] ep_cmp_fail_remove_index,
    output logic            [     NumChains-1:0] ep_dp_static_mask,
    // memory engine
    output mem_setup_t                           ep_mbist_setup,
    output logic            [   NumMemories-1:0] ep_mbist_mem_enable,
    output logic            [NumBackgrounds-1:0] ep_mbist_bg_enable,
    output logic                                 ep_mbist_clear_p,
    output logic                                 ep_mbist_start_p,
    output logic                                 ep_mbist_abort,
    input  logic                                 mbist_ep_busy,
    input  logic                                 mbist_ep_done_p,
    input  logic            [   NumMemories-1:0] mbist_ep_fail_flags,
    input  logic            [ MemFailReadsW-1:0] mbist_ep_fail_reads,
    input  logic                                 mbist_ep_fail_valid,
    input  mem_fail_entry_t                      mbist_ep_fail_head,
    input  logic            [    FailIndexW-1:0] mbist_ep_fail_head_index,
    input  logic            [    FailCountW-1:0] mbist_ep_fail_count,
    input  logic                                 mbist_ep_fail_overflow,
    output logic                                 ep_mbist_fail_remove_p,
    output logic            [    FailIndexW-1:0] ep_mbist_fail_remove_index,
    // repair chain
    output logic            [  RepairLenMax-1:0] ep_bisr_image,
    output logic            [    RepairLenW-1:0] ep_bisr_len_m1,
    output logic                                 ep_bisr_clear_p,
    output logic                                 ep_bisr_start_p,
    output logic                                 ep_bisr_abort,
    input  logic                                 bisr_ep_busy,
    input  logic                                 bisr_ep_done_p,
    input  logic                                 bisr_ep_mismatch,
    input  logic                                 bisr_ep_updated,
    input  logic            [    RepairLenW-1:0] bisr_ep_first_mismatch,
    // isolation
    output logic            [      TimeoutW-1:0] ep_iso_timeout,
    output logic                                 ep_iso_isolate_req,
    output logic                                 ep_iso_restore_req,
    input  logic                                 iso_ep_isolated,
    input  logic                                 iso_ep_restored,
    input  logic                                 iso_ep_error,
    input  logic                                 iso_ep_in_function
);

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // The whole endpoint sits in the cluster reset, which already contains rst_n.
  // The endpoint counts the datapath pulses itself, so that START clears the
  // counts before the sequencer starts.
  /* verilator lint_off UNUSEDSIGNAL */  // rst_n and datapath counts unused by design
  logic unused_inputs;
  assign unused_inputs = ^{rst_n, seq_ep_patterns_done, cmp_ep_windows_done, cmp_ep_windows_failed};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Link layer
  // ==========================================================================

  logic                                     link_ep_wr_valid;
  logic                                     link_ep_wr_last;
  logic                                     link_ep_wr_group;
  logic         [  RegAddrW-1:0]            link_ep_wr_addr;
  logic         [     RingW-1:0]            link_ep_wr_data;
  resp_code_e                               ep_link_wr_code;
  logic                                     link_ep_rd_valid;
  logic         [  RegAddrW-1:0]            link_ep_rd_addr;
  logic         [           2:0]            link_ep_rd_len;
  logic         [MaxReadLen-1:0][RingW-1:0] ep_link_rd_data;
  resp_code_e                               ep_link_rd_code;
  status_word_t                             sess_regs_status;
  logic                                     ep_link_status_req_p;

  jlb_ep_link u_link (
      .clk                 (clk),
      .rst_n               (ep_rst_n),
      .ep_id               (DomainId),
      .node_ep_rx_flit     (node_ep_rx_flit),
      .ep_node_tx_flit     (ep_node_tx_flit),
      .node_ep_tx_ready    (node_ep_tx_ready),
      .link_ep_wr_valid    (link_ep_wr_valid),
      .link_ep_wr_last     (link_ep_wr_last),
      .link_ep_wr_group    (link_ep_wr_group),
      .link_ep_wr_addr     (link_ep_wr_addr),
      .link_ep_wr_data     (link_ep_wr_data),
      .ep_link_wr_code     (ep_link_wr_code),
      .link_ep_rd_valid    (link_ep_rd_valid),
      .link_ep_rd_addr     (link_ep_rd_addr),
      .link_ep_rd_len      (link_ep_rd_len),
      .ep_link_rd_data     (ep_link_rd_data),
      .ep_link_rd_code     (ep_link_rd_code),
      .ep_link_status      (sess_regs_status),
      .ep_link_status_req_p(ep_link_status_req_p)
  );

  // ==========================================================================
  // Registers and buffers
  // ==========================================================================

  logic                      sess_regs_active;
  logic                      sess_regs_abort;
  logic                      sess_regs_end_p;
  logic       [    TagW-1:0] sess_regs_tag;
  logic       [PatternW-1:0] sess_regs_seeds_used;
  logic       [ WindowW-1:0] sess_regs_goldens_used;
  logic       [ WindowW-1:0] sess_regs_windows_failed;
  logic       [PatternW-1:0] sess_regs_patterns_done;
  logic                      sess_regs_dp_started;
  logic                      sess_regs_mem_started;
  logic                      regs_sess_start_p;
  logic       [    TagW-1:0] regs_sess_start_tag;
  sess_kind_e                regs_sess_start_kind;
  logic                      regs_sess_start_group;
  logic                      regs_sess_go_p;
  logic                      regs_sess_overflow_p;

  jlb_ep_regs #(
      .DomainId      (DomainId),
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (ep_rst_n),
      .link_ep_wr_valid          (link_ep_wr_valid),
      .link_ep_wr_last           (link_ep_wr_last),
      .link_ep_wr_group          (link_ep_wr_group),
      .link_ep_wr_addr           (link_ep_wr_addr),
      .link_ep_wr_data           (link_ep_wr_data),
      .ep_link_wr_code           (ep_link_wr_code),
      .link_ep_rd_valid          (link_ep_rd_valid),
      .link_ep_rd_addr           (link_ep_rd_addr),
      .link_ep_rd_len            (link_ep_rd_len),
      .ep_link_rd_data           (ep_link_rd_data),
      .ep_link_rd_code           (ep_link_rd_code),
      .sess_regs_active          (sess_regs_active),
      .sess_regs_abort           (sess_regs_abort),
      .sess_regs_end_p           (sess_regs_end_p),
      .sess_regs_status          (sess_regs_status),
      .sess_regs_tag             (sess_regs_tag),
      .sess_regs_seeds_used      (sess_regs_seeds_used),
      .sess_regs_goldens_used    (sess_regs_goldens_used),
      .sess_regs_windows_failed  (sess_regs_windows_failed),
      .sess_regs_patterns_done   (sess_regs_patterns_done),
      .sess_regs_dp_started      (sess_regs_dp_started),
      .sess_regs_mem_started     (sess_regs_mem_started),
      .regs_sess_start_p         (regs_sess_start_p),
      .regs_sess_start_tag       (regs_sess_start_tag),
      .regs_sess_start_kind      (regs_sess_start_kind),
      .regs_sess_start_group     (regs_sess_start_group),
      .regs_sess_go_p            (regs_sess_go_p),
      .regs_sess_overflow_p      (regs_sess_overflow_p),
      .ep_dp_cfg                 (ep_dp_cfg),
      .ep_iso_timeout            (ep_iso_timeout),
      .ep_dp_seed_valid          (ep_dp_seed_valid),
      .ep_dp_seed                (ep_dp_seed),
      .seq_ep_seed_pop_p         (seq_ep_seed_pop_p),
      .seq_ep_busy               (seq_ep_busy),
      .seq_ep_stall              (seq_ep_stall),
      .ep_cmp_golden_valid       (ep_cmp_golden_valid),
      .ep_cmp_golden             (ep_cmp_golden),
      .cmp_ep_golden_pop_p       (cmp_ep_golden_pop_p),
      .cmp_ep_idle               (cmp_ep_idle),
      .cmp_ep_fail_valid         (cmp_ep_fail_valid),
      .cmp_ep_fail_head          (cmp_ep_fail_head),
      .cmp_ep_fail_head_index    (cmp_ep_fail_head_index),
      .cmp_ep_fail_count         (cmp_ep_fail_count),
      .cmp_ep_fail_overflow      (cmp_ep_fail_overflow),
      .cmp_ep_fail_head_chain    (cmp_ep_fail_head_chain),
      .cmp_ep_chain_head         (cmp_ep_chain_head),
      .cmp_ep_chain_count        (cmp_ep_chain_count),
      .cmp_ep_snapshot           (cmp_ep_snapshot),
      .ep_cmp_fail_remove_p      (ep_cmp_fail_remove_p),
      .ep_cmp_fail_remove_index  (ep_cmp_fail_remove_index),
      .ep_dp_static_mask         (ep_dp_static_mask),
      .ep_mbist_setup            (ep_mbist_setup),
      .ep_mbist_mem_enable       (ep_mbist_mem_enable),
      .ep_mbist_bg_enable        (ep_mbist_bg_enable),
      .mbist_ep_fail_flags       (mbist_ep_fail_flags),
      .mbist_ep_fail_reads       (mbist_ep_fail_reads),
      .mbist_ep_fail_valid       (mbist_ep_fail_valid),
      .mbist_ep_fail_head        (mbist_ep_fail_head),
      .mbist_ep_fail_head_index  (mbist_ep_fail_head_index),
      .mbist_ep_fail_count       (mbist_ep_fail_count),
      .mbist_ep_fail_overflow    (mbist_ep_fail_overflow),
      .ep_mbist_fail_remove_p    (ep_mbist_fail_remove_p),
      .ep_mbist_fail_remove_index(ep_mbist_fail_remove_index),
      .ep_bisr_image             (ep_bisr_image),
      .ep_bisr_len_m1            (ep_bisr_len_m1),
      .bisr_ep_mismatch          (bisr_ep_mismatch),
      .bisr_ep_updated           (bisr_ep_updated),
      .bisr_ep_first_mismatch    (bisr_ep_first_mismatch)
  );

  // ==========================================================================
  // Session control
  // ==========================================================================

  jlb_ep_session u_session (
      .clk                     (clk),
      .rst_n                   (ep_rst_n),
      .sched_ep_abort          (sched_ep_abort),
      .ep_sched_idle           (ep_sched_idle),
      .regs_sess_start_p       (regs_sess_start_p),
      .regs_sess_start_tag     (regs_sess_start_tag),
      .regs_sess_start_kind    (regs_sess_start_kind),
      .regs_sess_start_group   (regs_sess_start_group),
      .regs_sess_go_p          (regs_sess_go_p),
      .regs_sess_overflow_p    (regs_sess_overflow_p),
      .sess_regs_active        (sess_regs_active),
      .sess_regs_abort         (sess_regs_abort),
      .sess_regs_end_p         (sess_regs_end_p),
      .sess_regs_status        (sess_regs_status),
      .sess_regs_tag           (sess_regs_tag),
      .sess_regs_seeds_used    (sess_regs_seeds_used),
      .sess_regs_goldens_used  (sess_regs_goldens_used),
      .sess_regs_windows_failed(sess_regs_windows_failed),
      .sess_regs_patterns_done (sess_regs_patterns_done),
      .sess_regs_dp_started    (sess_regs_dp_started),
      .sess_regs_mem_started   (sess_regs_mem_started),
      .ep_link_status_req_p    (ep_link_status_req_p),
      .ep_seq_start_p          (ep_seq_start_p),
      .ep_seq_abort            (ep_seq_abort),
      .seq_ep_seed_pop_p       (seq_ep_seed_pop_p),
      .seq_ep_busy             (seq_ep_busy),
      .seq_ep_done_p           (seq_ep_done_p),
      .seq_ep_pattern_p        (seq_ep_pattern_p),
      .cmp_ep_golden_pop_p     (cmp_ep_golden_pop_p),
      .cmp_ep_compare_p        (cmp_ep_compare_p),
      .cmp_ep_compare_fail     (cmp_ep_compare_fail),
      .cmp_ep_idle             (cmp_ep_idle),
      .cmp_ep_fail_count       (cmp_ep_fail_count),
      .cmp_ep_fail_overflow    (cmp_ep_fail_overflow),
      .ep_mbist_clear_p        (ep_mbist_clear_p),
      .ep_mbist_start_p        (ep_mbist_start_p),
      .ep_mbist_abort          (ep_mbist_abort),
      .mbist_ep_busy           (mbist_ep_busy),
      .mbist_ep_done_p         (mbist_ep_done_p),
      .mbist_ep_fail_flags     (mbist_ep_fail_flags),
      .mbist_ep_fail_count     (mbist_ep_fail_count),
      .mbist_ep_fail_overflow  (mbist_ep_fail_overflow),
      .ep_bisr_clear_p         (ep_bisr_clear_p),
      .ep_bisr_start_p         (ep_bisr_start_p),
      .ep_bisr_abort           (ep_bisr_abort),
      .bisr_ep_busy            (bisr_ep_busy),
      .bisr_ep_done_p          (bisr_ep_done_p),
      .bisr_ep_mismatch        (bisr_ep_mismatch),
      .ep_iso_isolate_req      (ep_iso_isolate_req),
      .ep_iso_restore_req      (ep_iso_restore_req),
      .iso_ep_isolated         (iso_ep_isolated),
      .iso_ep_restored         (iso_ep_restored),
      .iso_ep_error            (iso_ep_error),
      .iso_ep_in_function      (iso_ep_in_function)
  );

endmodule
