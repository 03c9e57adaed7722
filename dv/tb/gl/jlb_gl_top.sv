// ============================================================================
// jlb_gl_top.sv
// Netlist wrapper with the probe points of the top testbench
// ============================================================================

// The top testbench watches a few nets inside the host, the scheduler and the
// ring nodes. A flat netlist has none of them, so this wrapper offers them as
// idle signals. The testbench harness takes it in place of jlb_top when
// JLB_GATE_LEVEL is defined. Only test cases that leave the link, channel,
// status-flip and budget-race probes off can run against it.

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
  // Idle probe points
  // ==========================================================================

  logic ctrl_rst_n;

  assign ctrl_rst_n = 1'b0;

  jlb_gl_host_probe u_host ();

  jlb_gl_sched_probe u_sched ();

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    jlb_gl_domain_probe u_domain ();
  end

endmodule
