// ============================================================================
// tb_sched_scan_en.sv
// tb_sched with two domains lacking one-cycle scan enable
// ============================================================================

`timescale 1ns / 1ps

module tb_sched_scan_en;

  tb_sched #(.ScanEnOneCycle(4'b1010)) u_bench ();

endmodule
