// ============================================================================
// jlb_gl_node_probe.sv
// Idle ring output probe point for netlist runs
// ============================================================================

module jlb_gl_node_probe
  import jlb_pkg::*;
();

  ring_flit_t ring_out_flit;

  assign ring_out_flit = '0;

endmodule
