// ============================================================================
// jlb_gl_domain_probe.sv
// Idle ring node and endpoint probe points for netlist runs
// ============================================================================

module jlb_gl_domain_probe
  import jlb_pkg::*;
();

  jlb_gl_node_probe u_node ();

  jlb_gl_ep_probe u_ep ();

endmodule
