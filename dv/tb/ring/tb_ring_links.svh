// =============================================================================
// tb_ring_links.svh
// Fault injectors on the ring links
// =============================================================================

// Included after tb_ring_clock.svh. Link k carries the words into node k, the
// last link the words back to the host.

// A bench may clear a one-shot fault from its cycle process as well as from
// the tests
/* verilator lint_off MULTIDRIVEN */
fault_cfg_t                               fault_cfg           [  NumLinks];
/* verilator lint_on MULTIDRIVEN */
logic         [  NumLinks-1:0]            fault_hit_p;

for (genvar k = 0; k < NumLinks; k++) begin : g_link
  tb_ring_fault u_fault (
      .clk        (clk),
      .rst_n      (rst_n),
      .fault_cfg  (fault_cfg[k]),
      .in_flit    (link_raw[k]),
      .out_flit   (link_out[k]),
      .fault_hit_p(fault_hit_p[k])
  );
end
