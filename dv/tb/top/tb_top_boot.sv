// ============================================================================
// tb_top_boot.sv
// Top-level testbench with automatic repair after por_n
// ============================================================================

`timescale 1ns / 1ps

module tb_top_boot;

  // Every domain is repaired from the table at this base with no software
  localparam logic [31:0] RepairBase = 32'h0001_8000;
  localparam logic [3:0] RepairAuto = 4'hF;

  tb_top #(
      .BootRepairBase(RepairBase),
      .BootRepairAuto(RepairAuto)
  ) u_bench ();

endmodule
