// ============================================================================
// jlb_ep_regs_formal.sv
// Formal harness for pushes to the endpoint buffers
// ============================================================================

module jlb_ep_regs_formal
  import jlb_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                link_ep_wr_valid,
    input logic                                link_ep_wr_last,
    input logic                                link_ep_wr_group,
    input logic            [     RegAddrW-1:0] link_ep_wr_addr,
    input logic            [        RingW-1:0] link_ep_wr_data,
    input logic                                link_ep_rd_valid,
    input logic            [     RegAddrW-1:0] link_ep_rd_addr,
    input logic            [              2:0] link_ep_rd_len,
    input logic                                sess_regs_active,
    input logic                                sess_regs_abort,
    input logic                                sess_regs_end_p,
    input status_word_t                        sess_regs_status,
    input logic            [         TagW-1:0] sess_regs_tag,
    input logic            [     PatternW-1:0] sess_regs_seeds_used,
    input logic            [      WindowW-1:0] sess_regs_goldens_used,
    input logic            [      WindowW-1:0] sess_regs_windows_failed,
    input logic            [     PatternW-1:0] sess_regs_patterns_done,
    input logic                                sess_regs_dp_started,
    input logic                                seq_ep_seed_pop_p,
    input logic                                seq_ep_busy,
    input logic                                seq_ep_stall,
    input logic                                cmp_ep_golden_pop_p,
    input logic                                cmp_ep_idle,
    input logic                                cmp_ep_fail_valid,
    input fail_entry_t                         cmp_ep_fail_head,
    input logic            [   FailIndexW-1:0] cmp_ep_fail_head_index,
    input logic            [   FailCountW-1:0] cmp_ep_fail_count,
    input logic                                cmp_ep_fail_overflow,
    input logic            [        MisrW-1:0] cmp_ep_snapshot,
    input logic                                sess_regs_mem_started,
    input logic            [  NumMemories-1:0] mbist_ep_fail_flags,
    input logic            [MemFailReadsW-1:0] mbist_ep_fail_reads,
    input logic                                mbist_ep_fail_valid,
    input mem_fail_entry_t                     mbist_ep_fail_head,
    input logic            [   FailIndexW-1:0] mbist_ep_fail_head_index,
    input logic            [   FailCountW-1:0] mbist_ep_fail_count,
    input logic                                mbist_ep_fail_overflow,
    input logic                                bisr_ep_mismatch,
    input logic                                bisr_ep_updated,
    input logic            [   RepairLenW-1:0] bisr_ep_first_mismatch
);

  resp_code_e                                   ep_link_wr_code;
  logic         [    MaxReadLen-1:0][RingW-1:0] ep_link_rd_data;
  resp_code_e                                   ep_link_rd_code;
  logic                                         regs_sess_start_p;
  logic         [          TagW-1:0]            regs_sess_start_tag;
  logic                                         regs_sess_overflow_p;
  session_cfg_t                                 ep_dp_cfg;
  logic         [      TimeoutW-1:0]            ep_iso_timeout;
  logic                                         ep_dp_seed_valid;
  seed_entry_t                                  ep_dp_seed;
  logic                                         ep_cmp_golden_valid;
  logic         [         MisrW-1:0]            ep_cmp_golden;
  logic                                         ep_cmp_fail_remove_p;
  logic         [    FailIndexW-1:0]            ep_cmp_fail_remove_index;
  logic         [     NumChains-1:0]            ep_dp_static_mask;
  sess_kind_e                                   regs_sess_start_kind;
  logic                                         regs_sess_start_group;
  logic                                         regs_sess_go_p;
  mem_setup_t                                   ep_mbist_setup;
  logic         [   NumMemories-1:0]            ep_mbist_mem_enable;
  logic         [NumBackgrounds-1:0]            ep_mbist_bg_enable;
  logic                                         ep_mbist_fail_remove_p;
  logic         [    FailIndexW-1:0]            ep_mbist_fail_remove_index;
  logic         [  RepairLenMax-1:0]            ep_bisr_image;
  logic         [    RepairLenW-1:0]            ep_bisr_len_m1;

  jlb_ep_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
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
      .regs_sess_start_p         (regs_sess_start_p),
      .regs_sess_start_tag       (regs_sess_start_tag),
      .regs_sess_start_kind      (regs_sess_start_kind),
      .regs_sess_start_group     (regs_sess_start_group),
      .regs_sess_go_p            (regs_sess_go_p),
      .sess_regs_mem_started     (sess_regs_mem_started),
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

endmodule

// ============================================================================
// Push to a full buffer
// ============================================================================

// The register block refuses a push to a full buffer itself, so a buffer never
// sees one. The proof holds for every input and register state.
module jlb_ep_buf_formal (
    input logic clk,
    input logic buf_push,
    input logic buf_full
);

  always_ff @(posedge clk) begin
    a_no_push_full : assert (!(buf_push && buf_full));
  end

endmodule

bind jlb_ep_buf jlb_ep_buf_formal u_jlb_ep_buf_formal (
    .clk     (clk),
    .buf_push(buf_push),
    .buf_full(buf_full)
);
