// ============================================================================
// jlb_domain.sv
// One domain cluster: node, endpoint, datapath and isolation
// ============================================================================

module jlb_domain
  import jlb_pkg::*;
#(
    parameter logic [NodeW-1:0] DomainId       = '0,
    parameter logic             ScanEnOneCycle = 1'b1
) (
    input  logic                       clk,
    // The isolation unit and the cluster reset request sample the controller reset
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       por_n,
    input  logic                       dom_pwr_on_async,
    input  ring_flit_t                 ring_in_flit,
    output ring_flit_t                 ring_out_flit,
    input  logic                       sched_ep_abort,
    output logic                       ep_sched_idle,
    output logic                       dom_pwr_on_sync,
    output logic       [NumChains-1:0] dom_scan_in,
    input  logic       [NumChains-1:0] dom_scan_out,
    output logic                       dom_scan_en,
    output logic                       dom_clk_en,
    output logic                       dom_iso_req,
    output logic                       dom_rst_req,
    input  logic                       dom_iso_ack,
    input  logic                       dom_rst_ack,
    output logic                       dom_mem_test_en,
    output logic       [  MemIdxW-1:0] dom_mem_sel,
    output logic       [ MemAddrW-1:0] dom_mem_addr,
    output logic                       dom_mem_we,
    output logic                       dom_mem_re,
    output logic       [ MemDataW-1:0] dom_mem_wdata,
    input  logic       [ MemDataW-1:0] dom_mem_rdata,
    output logic                       dom_rep_shift,
    output logic                       dom_rep_update,
    output logic                       dom_rep_si,
    input  logic                       dom_rep_so,
    output logic                       dom_repair_done
);

  // ==========================================================================
  // Power and cluster reset
  // ==========================================================================

  logic pwr_on_sync;
  logic cluster_rst_req_n;
  logic cluster_rst_n;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_pwr_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(dom_pwr_on_async),
      .sync_out(pwr_on_sync)
  );

  // rst_n and a power-down reach the cluster as a request sampled on clock
  // edges, because the endpoint and repair chain feed the por_n-only
  // isolation flops. rst_n also clears pwr_on_sync, which holds the request
  // low for two edges after a pulse too short to be sampled.
  assign cluster_rst_req_n = rst_n && pwr_on_sync;

  jlb_rst_sample u_cluster_rst (
      .clk        (clk),
      .rst_async_n(por_n),
      .rst_req_n  (cluster_rst_req_n),
      .rst_sync_n (cluster_rst_n)
  );

  // Power is reported only once the cluster reset has been released, so the
  // node never delivers a packet to an endpoint that is still in reset
  assign dom_pwr_on_sync = pwr_on_sync && cluster_rst_n;

  // ==========================================================================
  // Ring node
  // ==========================================================================

  ring_flit_t node_ep_rx_flit;
  ring_flit_t ep_node_tx_flit;
  logic       node_ep_tx_ready;

  jlb_snet_node #(
      .NodeId(DomainId)
  ) u_node (
      .clk             (clk),
      .rst_n           (rst_n),
      .dom_pwr_on      (dom_pwr_on_sync),
      .ring_in_flit    (ring_in_flit),
      .ring_out_flit   (ring_out_flit),
      .node_ep_rx_flit (node_ep_rx_flit),
      .ep_node_tx_flit (ep_node_tx_flit),
      .node_ep_tx_ready(node_ep_tx_ready)
  );

  // ==========================================================================
  // Endpoint
  // ==========================================================================

  session_cfg_t                         ep_dp_cfg;
  logic                                 ep_seq_start_p;
  logic                                 ep_seq_abort;
  logic                                 ep_dp_seed_valid;
  seed_entry_t                          ep_dp_seed;
  logic                                 seq_ep_seed_pop_p;
  logic                                 seq_ep_busy;
  logic                                 seq_ep_done_p;
  logic                                 seq_ep_pattern_p;
  logic            [      PatternW-1:0] seq_ep_patterns_done;
  logic                                 seq_ep_stall;
  logic                                 ep_cmp_golden_valid;
  logic            [         MisrW-1:0] ep_cmp_golden;
  logic                                 cmp_ep_golden_pop_p;
  logic                                 cmp_ep_compare_p;
  logic                                 cmp_ep_compare_fail;
  logic                                 cmp_ep_idle;
  logic            [       WindowW-1:0] cmp_ep_windows_done;
  logic            [       WindowW-1:0] cmp_ep_windows_failed;
  logic                                 cmp_ep_fail_valid;
  fail_entry_t                          cmp_ep_fail_head;
  logic            [    FailIndexW-1:0] cmp_ep_fail_head_index;
  logic            [    FailCountW-1:0] cmp_ep_fail_count;
  logic                                 cmp_ep_fail_overflow;
  logic                                 cmp_ep_fail_head_chain;
  logic            [     NumChains-1:0] cmp_ep_chain_head;
  logic            [   ChainCountW-1:0] cmp_ep_chain_count;
  logic            [         MisrW-1:0] cmp_ep_snapshot;
  logic                                 ep_cmp_fail_remove_p;
  logic            [    FailIndexW-1:0] ep_cmp_fail_remove_index;
  logic            [     NumChains-1:0] ep_dp_static_mask;
  logic            [      TimeoutW-1:0] ep_iso_timeout;
  logic                                 ep_iso_isolate_req;
  logic                                 ep_iso_restore_req;
  logic                                 iso_ep_isolated;
  logic                                 iso_ep_restored;
  logic                                 iso_ep_error;
  logic                                 iso_ep_in_function;
  logic                                 iso_seq_force_clk;

  mem_setup_t                           ep_mbist_setup;
  logic            [   NumMemories-1:0] ep_mbist_mem_enable;
  logic            [NumBackgrounds-1:0] ep_mbist_bg_enable;
  logic                                 ep_mbist_clear_p;
  logic                                 ep_mbist_start_p;
  logic                                 ep_mbist_abort;
  logic                                 mbist_ep_busy;
  logic                                 mbist_ep_done_p;
  logic            [   NumMemories-1:0] mbist_ep_fail_flags;
  logic            [ MemFailReadsW-1:0] mbist_ep_fail_reads;
  logic                                 mbist_ep_fail_valid;
  mem_fail_entry_t                      mbist_ep_fail_head;
  logic            [    FailIndexW-1:0] mbist_ep_fail_head_index;
  logic            [    FailCountW-1:0] mbist_ep_fail_count;
  logic                                 mbist_ep_fail_overflow;
  logic                                 ep_mbist_fail_remove_p;
  logic            [    FailIndexW-1:0] ep_mbist_fail_remove_index;

  logic            [  RepairLenMax-1:0] ep_bisr_image;
  logic            [    RepairLenW-1:0] ep_bisr_len_m1;
  logic                                 ep_bisr_clear_p;
  logic                                 ep_bisr_start_p;
  logic                                 ep_bisr_abort;
  logic                                 bisr_ep_busy;
  logic                                 bisr_ep_done_p;
  logic                                 bisr_ep_mismatch;
  logic                                 bisr_ep_updated;
  logic            [    RepairLenW-1:0] bisr_ep_first_mismatch;

  jlb_ep #(
      .DomainId      (DomainId),
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_ep (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ep_rst_n                  (cluster_rst_n),
      .node_ep_rx_flit           (node_ep_rx_flit),
      .ep_node_tx_flit           (ep_node_tx_flit),
      .node_ep_tx_ready          (node_ep_tx_ready),
      .sched_ep_abort            (sched_ep_abort),
      .ep_sched_idle             (ep_sched_idle),
      .ep_dp_cfg                 (ep_dp_cfg),
      .ep_seq_start_p            (ep_seq_start_p),
      .ep_seq_abort              (ep_seq_abort),
      .ep_dp_seed_valid          (ep_dp_seed_valid),
      .ep_dp_seed                (ep_dp_seed),
      .seq_ep_seed_pop_p         (seq_ep_seed_pop_p),
      .seq_ep_busy               (seq_ep_busy),
      .seq_ep_done_p             (seq_ep_done_p),
      .seq_ep_pattern_p          (seq_ep_pattern_p),
      .seq_ep_patterns_done      (seq_ep_patterns_done),
      .seq_ep_stall              (seq_ep_stall),
      .ep_cmp_golden_valid       (ep_cmp_golden_valid),
      .ep_cmp_golden             (ep_cmp_golden),
      .cmp_ep_golden_pop_p       (cmp_ep_golden_pop_p),
      .cmp_ep_compare_p          (cmp_ep_compare_p),
      .cmp_ep_compare_fail       (cmp_ep_compare_fail),
      .cmp_ep_idle               (cmp_ep_idle),
      .cmp_ep_windows_done       (cmp_ep_windows_done),
      .cmp_ep_windows_failed     (cmp_ep_windows_failed),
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
      .ep_mbist_clear_p          (ep_mbist_clear_p),
      .ep_mbist_start_p          (ep_mbist_start_p),
      .ep_mbist_abort            (ep_mbist_abort),
      .mbist_ep_busy             (mbist_ep_busy),
      .mbist_ep_done_p           (mbist_ep_done_p),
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
      .ep_bisr_clear_p           (ep_bisr_clear_p),
      .ep_bisr_start_p           (ep_bisr_start_p),
      .ep_bisr_abort             (ep_bisr_abort),
      .bisr_ep_busy              (bisr_ep_busy),
      .bisr_ep_done_p            (bisr_ep_done_p),
      .bisr_ep_mismatch          (bisr_ep_mismatch),
      .bisr_ep_updated           (bisr_ep_updated),
      .bisr_ep_first_mismatch    (bisr_ep_first_mismatch),
      .ep_iso_timeout            (ep_iso_timeout),
      .ep_iso_isolate_req        (ep_iso_isolate_req),
      .ep_iso_restore_req        (ep_iso_restore_req),
      .iso_ep_isolated           (iso_ep_isolated),
      .iso_ep_restored           (iso_ep_restored),
      .iso_ep_error              (iso_ep_error),
      .iso_ep_in_function        (iso_ep_in_function)
  );

  // ==========================================================================
  // Datapath
  // ==========================================================================

  // The clock force enters the sequencer ahead of its clock-enable flop,
  // so dom_clk_en stays a plain register output
  jlb_dp u_dp (
      .clk                     (clk),
      .rst_n                   (cluster_rst_n),
      .ep_dp_cfg               (ep_dp_cfg),
      .ep_seq_start_p          (ep_seq_start_p),
      .ep_seq_abort            (ep_seq_abort),
      .iso_seq_force_clk       (iso_seq_force_clk),
      .ep_dp_seed_valid        (ep_dp_seed_valid),
      .ep_dp_seed              (ep_dp_seed),
      .seq_ep_seed_pop_p       (seq_ep_seed_pop_p),
      .seq_ep_busy             (seq_ep_busy),
      .seq_ep_done_p           (seq_ep_done_p),
      .seq_ep_pattern_p        (seq_ep_pattern_p),
      .seq_ep_patterns_done    (seq_ep_patterns_done),
      .seq_ep_stall            (seq_ep_stall),
      .ep_cmp_golden_valid     (ep_cmp_golden_valid),
      .ep_cmp_golden           (ep_cmp_golden),
      .cmp_ep_golden_pop_p     (cmp_ep_golden_pop_p),
      .cmp_ep_compare_p        (cmp_ep_compare_p),
      .cmp_ep_compare_fail     (cmp_ep_compare_fail),
      .cmp_ep_idle             (cmp_ep_idle),
      .cmp_ep_windows_done     (cmp_ep_windows_done),
      .cmp_ep_windows_failed   (cmp_ep_windows_failed),
      .cmp_ep_snapshot         (cmp_ep_snapshot),
      .cmp_ep_fail_valid       (cmp_ep_fail_valid),
      .cmp_ep_fail_head        (cmp_ep_fail_head),
      .cmp_ep_fail_head_index  (cmp_ep_fail_head_index),
      .cmp_ep_fail_count       (cmp_ep_fail_count),
      .cmp_ep_fail_overflow    (cmp_ep_fail_overflow),
      .cmp_ep_fail_head_chain  (cmp_ep_fail_head_chain),
      .cmp_ep_chain_head       (cmp_ep_chain_head),
      .cmp_ep_chain_count      (cmp_ep_chain_count),
      .ep_cmp_fail_remove_p    (ep_cmp_fail_remove_p),
      .ep_cmp_fail_remove_index(ep_cmp_fail_remove_index),
      .ep_dp_static_mask       (ep_dp_static_mask),
      .dom_scan_in             (dom_scan_in),
      .dom_scan_out            (dom_scan_out),
      .dom_scan_en             (dom_scan_en),
      .dom_clk_en              (dom_clk_en)
  );

  // ==========================================================================
  // Memory BIST and repair chain
  // ==========================================================================

  jlb_mbist u_mbist (
      .clk                       (clk),
      .rst_n                     (cluster_rst_n),
      .ep_mbist_setup            (ep_mbist_setup),
      .ep_mbist_mem_enable       (ep_mbist_mem_enable),
      .ep_mbist_bg_enable        (ep_mbist_bg_enable),
      .ep_mbist_clear_p          (ep_mbist_clear_p),
      .ep_mbist_start_p          (ep_mbist_start_p),
      .ep_mbist_abort            (ep_mbist_abort),
      .mbist_ep_busy             (mbist_ep_busy),
      .mbist_ep_done_p           (mbist_ep_done_p),
      .mbist_ep_fail_flags       (mbist_ep_fail_flags),
      .mbist_ep_fail_reads       (mbist_ep_fail_reads),
      .mbist_ep_fail_valid       (mbist_ep_fail_valid),
      .mbist_ep_fail_head        (mbist_ep_fail_head),
      .mbist_ep_fail_head_index  (mbist_ep_fail_head_index),
      .mbist_ep_fail_count       (mbist_ep_fail_count),
      .mbist_ep_fail_overflow    (mbist_ep_fail_overflow),
      .ep_mbist_fail_remove_p    (ep_mbist_fail_remove_p),
      .ep_mbist_fail_remove_index(ep_mbist_fail_remove_index),
      .dom_mem_test_en           (dom_mem_test_en),
      .dom_mem_sel               (dom_mem_sel),
      .dom_mem_addr              (dom_mem_addr),
      .dom_mem_we                (dom_mem_we),
      .dom_mem_re                (dom_mem_re),
      .dom_mem_wdata             (dom_mem_wdata),
      .dom_mem_rdata             (dom_mem_rdata)
  );

  jlb_bisr u_bisr (
      .clk                   (clk),
      .rst_n                 (cluster_rst_n),
      .ep_bisr_image         (ep_bisr_image),
      .ep_bisr_len_m1        (ep_bisr_len_m1),
      .ep_bisr_clear_p       (ep_bisr_clear_p),
      .ep_bisr_start_p       (ep_bisr_start_p),
      .ep_bisr_abort         (ep_bisr_abort),
      .bisr_ep_busy          (bisr_ep_busy),
      .bisr_ep_done_p        (bisr_ep_done_p),
      .bisr_ep_mismatch      (bisr_ep_mismatch),
      .bisr_ep_updated       (bisr_ep_updated),
      .bisr_ep_first_mismatch(bisr_ep_first_mismatch),
      .dom_rep_shift         (dom_rep_shift),
      .dom_rep_si            (dom_rep_si),
      .dom_rep_update        (dom_rep_update),
      .dom_rep_so            (dom_rep_so)
  );

  // ==========================================================================
  // Isolation
  // ==========================================================================

  jlb_iso u_iso (
      .clk               (clk),
      .por_n             (por_n),
      .rst_n             (rst_n),
      .dom_pwr_on        (dom_pwr_on_sync),
      .ep_iso_timeout    (ep_iso_timeout),
      .ep_iso_isolate_req(ep_iso_isolate_req),
      .ep_iso_restore_req(ep_iso_restore_req),
      .iso_ep_isolated   (iso_ep_isolated),
      .iso_ep_restored   (iso_ep_restored),
      .iso_ep_error      (iso_ep_error),
      .iso_ep_in_function(iso_ep_in_function),
      .iso_seq_force_clk (iso_seq_force_clk),
      .dom_iso_req       (dom_iso_req),
      .dom_rst_req       (dom_rst_req),
      .dom_iso_ack       (dom_iso_ack),
      .dom_rst_ack       (dom_rst_ack),
      .dom_pwr_on_async  (dom_pwr_on_async),
      .dom_rep_update    (dom_rep_update),
      .dom_repair_done   (dom_repair_done)
  );

endmodule
