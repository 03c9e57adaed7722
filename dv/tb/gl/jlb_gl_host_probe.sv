// ============================================================================
// jlb_gl_host_probe.sv
// Host ring and idle channel probes for netlist runs
// ============================================================================

module jlb_gl_host_probe
  import jlb_pkg::*;
(
    input ring_flit_t host_ring_flit,
    input ring_flit_t ring_host_flit
);

  logic [NumDomains-1:0]       host_chan_cpl_valid;
  logic [NumDomains-1:0]       chan_host_req_valid;
  logic [NumDomains-1:0]       host_chan_req_ready;
  logic [NumDomains-1:0]       chan_host_req_last;
  logic [NumDomains-1:0][31:0] chan_host_req_data;

  assign host_chan_cpl_valid = '0;
  assign chan_host_req_valid = '0;
  assign host_chan_req_ready = '0;
  assign chan_host_req_last  = '0;
  assign chan_host_req_data  = '0;

endmodule
