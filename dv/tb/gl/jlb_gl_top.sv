// ============================================================================
// jlb_gl_top.sv
// Netlist wrapper with the probe points of the top testbench
// ============================================================================

// The top testbench watches a few nets inside the host, the scheduler and the
// ring nodes. The ring links, the endpoint receive flits, the controller reset
// and the program end pulse are register outputs in the RTL, and synthesis
// keeps the register names, so jlb_gl_taps.svh, written from the netlist by
// dv/tb/gl/gen_probes.py, drives these probes from the same registers. The
// channel, scheduler and endpoint abort probes stay idle, and a force on a
// probe does not reach the netlist. The testbench harness takes this wrapper
// in place of jlb_top when JLB_GATE_LEVEL is defined.

module jlb_gl_top
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
`define JLB_TB_IN(type, name) input type name,
`define JLB_TB_OUT(type, name) output type name,
`include "jlb_tb_device_ports.svh"
`undef JLB_TB_IN
`undef JLB_TB_OUT
    input logic clk,
    input logic tck,
    input logic por_n,
    input logic rst_n,
    input logic trst_n
);

  // ==========================================================================
  // Netlist
  // ==========================================================================

  jlb_top_netlist u_netlist (.*);

  // ==========================================================================
  // Probe points
  // ==========================================================================

  // Link 0 runs from the host to node 0, link d + 1 from node d onwards
  ring_flit_t tap_link_flit      [NumDomains+1];
  ring_flit_t tap_node_ep_rx_flit[NumDomains];
  logic       tap_ctrl_rst_n;
  logic       tap_prog_end_p;

`include "jlb_gl_taps.svh"

  logic ctrl_rst_n;

  assign ctrl_rst_n = tap_ctrl_rst_n;

  jlb_gl_host_probe u_host (
      .host_ring_flit(tap_link_flit[0]),
      .ring_host_flit(tap_link_flit[NumDomains])
  );

  jlb_gl_sched_probe u_sched (.sched_regs_prog_end_p(tap_prog_end_p));

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    jlb_gl_domain_probe u_domain (
        .ring_in_flit   (tap_link_flit[d]),
        .ring_out_flit  (tap_link_flit[d+1]),
        .node_ep_rx_flit(tap_node_ep_rx_flit[d])
    );
  end

endmodule
