// ============================================================================
// jlb_gl_domain_probe.sv
// Idle ring node probe point for netlist runs
// ============================================================================

module jlb_gl_domain_probe
  import jlb_pkg::*;
();

  jlb_gl_node_probe u_node ();

endmodule
