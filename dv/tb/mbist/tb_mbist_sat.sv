// ============================================================================
// tb_mbist_sat.sv
// March engine testbench with a 4-bit failing read count
// ============================================================================

`timescale 1ns / 1ps

module tb_mbist_sat;

  tb_mbist #(.ReadsW(4)) u_bench ();

endmodule
