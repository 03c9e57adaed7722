// ============================================================================
// jlb_gl_ep_probe.sv
// Idle endpoint abort probe point for netlist runs
// ============================================================================

module jlb_gl_ep_probe ();

  logic sched_ep_abort;

  assign sched_ep_abort = 1'b0;

endmodule
