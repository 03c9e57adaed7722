// ============================================================================
// jlb_gl_sched_probe.sv
// Program end and idle scheduler probes for netlist runs
// ============================================================================

module jlb_gl_sched_probe
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input logic sched_regs_prog_end_p
);

  logic        [NumDomains-1:0] admit_ctx_start_p;
  sched_cfg_t                   regs_sched_cfg;
  logic                         fetch_req_beat_valid_q;
  fetch_beat_t                  fetch_req_beat_q;

  assign admit_ctx_start_p      = '0;
  assign regs_sched_cfg         = '0;
  assign fetch_req_beat_valid_q = 1'b0;
  assign fetch_req_beat_q       = '0;

endmodule
