// ============================================================================
// tb_top_boot.sv
// tb_top with automatic repair of every domain
// ============================================================================

`timescale 1ns / 1ps

module tb_top_boot;

  tb_top #(
      .BootRepairBase(32'h0001_8000),
      .BootRepairAuto(4'hF)
  ) u_bench ();

endmodule
