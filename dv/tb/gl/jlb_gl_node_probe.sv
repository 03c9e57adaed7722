// ============================================================================
// jlb_gl_node_probe.sv
// Idle ring probe points for netlist runs
// ============================================================================

module jlb_gl_node_probe
  import jlb_pkg::*;
();

  ring_flit_t ring_in_flit;
  ring_flit_t ring_out_flit;
  ring_flit_t node_ep_rx_flit;

  assign ring_in_flit    = '0;
  assign ring_out_flit   = '0;
  assign node_ep_rx_flit = '0;

endmodule
