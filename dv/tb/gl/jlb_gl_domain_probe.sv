// ============================================================================
// jlb_gl_domain_probe.sv
// Ring node and idle endpoint probes for netlist runs
// ============================================================================

module jlb_gl_domain_probe
  import jlb_pkg::*;
(
    input ring_flit_t ring_in_flit,
    input ring_flit_t ring_out_flit,
    input ring_flit_t node_ep_rx_flit
);

  jlb_gl_node_probe u_node (.*);

  jlb_gl_ep_probe u_ep ();

endmodule
