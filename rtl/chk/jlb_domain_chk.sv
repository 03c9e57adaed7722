// ============================================================================
// jlb_domain_chk.sv
// Assertions for the memory and repair ports of a cluster
// ============================================================================

module jlb_domain_chk
  import jlb_pkg::*;
#(
    parameter logic ScanEnOneCycle = 1'b1
) (
    input logic clk,
    input logic cluster_rst_n,
    input logic dom_iso_req,
    input logic dom_rst_req,
    input logic iso_ep_isolated,
    input logic iso_seq_force_clk,
    input logic dom_scan_en,
    input logic dom_clk_en,
    input logic dom_mem_test_en,
    input logic dom_mem_we,
    input logic dom_mem_re,
    input logic dom_rep_shift,
    input logic dom_rep_update,
    input logic ep_seq_start_p,
    input session_cfg_t ep_dp_cfg
);

  // ==========================================================================
  // Memory test bus
  // ==========================================================================

  a_mem_test_isolated :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      dom_mem_test_en |-> dom_iso_req && iso_ep_isolated)
  else $error("jlb_domain: memory test enable on a domain not isolated");

  a_mem_test_outside_reset :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      dom_mem_test_en |-> !dom_rst_req && !iso_seq_force_clk)
  else $error("jlb_domain: memory test enable during reset or release");

  a_mem_test_clocks :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      dom_mem_test_en |-> dom_clk_en && !dom_scan_en)
  else $error("jlb_domain: memory test with the clock gated or scan enabled");

  a_mem_enables_in_test :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      (dom_mem_we || dom_mem_re) |-> dom_mem_test_en)
  else $error("jlb_domain: memory enable outside the test");

  // ==========================================================================
  // Repair chain
  // ==========================================================================

  a_rep_shift_isolated :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      (dom_rep_shift || dom_rep_update) |-> dom_iso_req && iso_ep_isolated && !dom_rst_req)
  else $error("jlb_domain: repair chain moved on a domain not isolated");

  a_rep_shift_clocks :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      (dom_rep_shift || dom_rep_update) |-> dom_clk_en && !dom_scan_en)
  else $error("jlb_domain: repair chain moved with the clock gated or scan enabled");

  // ==========================================================================
  // Launch rule
  // ==========================================================================

  // A domain whose scan enable needs more than one cycle only shifts in LOC
  // with a settle of 1 or 2
  a_seq_start_launch_rule :
  assert property (@(posedge clk) disable iff (!cluster_rst_n)
      ep_seq_start_p && !ScanEnOneCycle |-> !ep_dp_cfg.launch_shift && (ep_dp_cfg.settle != '0))
  else $error("jlb_domain: sequencer started against the launch rule");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_mem_test :
  cover property (@(posedge clk) disable iff (!cluster_rst_n) dom_mem_test_en && dom_mem_re);
  c_rep_update :
  cover property (@(posedge clk) disable iff (!cluster_rst_n) dom_rep_update);

endmodule

bind jlb_domain jlb_domain_chk #(
    .ScanEnOneCycle(ScanEnOneCycle)
) u_jlb_domain_chk (
    .clk              (clk),
    .cluster_rst_n    (cluster_rst_n),
    .dom_iso_req      (dom_iso_req),
    .dom_rst_req      (dom_rst_req),
    .iso_ep_isolated  (iso_ep_isolated),
    .iso_seq_force_clk(iso_seq_force_clk),
    .dom_scan_en      (dom_scan_en),
    .dom_clk_en       (dom_clk_en),
    .dom_mem_test_en  (dom_mem_test_en),
    .dom_mem_we       (dom_mem_we),
    .dom_mem_re       (dom_mem_re),
    .dom_rep_shift    (dom_rep_shift),
    .dom_rep_update   (dom_rep_update),
    .ep_seq_start_p   (ep_seq_start_p),
    .ep_dp_cfg        (ep_dp_cfg)
);
