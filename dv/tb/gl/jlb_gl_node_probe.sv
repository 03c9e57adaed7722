// ============================================================================
// jlb_gl_node_probe.sv
// Ring node probe points for netlist runs
// ============================================================================

module jlb_gl_node_probe
  import jlb_pkg::*;
(
    input ring_flit_t ring_in_flit,
    input ring_flit_t ring_out_flit,
    input ring_flit_t node_ep_rx_flit
);

endmodule
