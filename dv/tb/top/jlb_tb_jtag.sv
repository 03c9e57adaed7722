// ============================================================================
// jlb_tb_jtag.sv
// JTAG TAP driver
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_jtag (
    input  logic tck,
    output logic jtag_tms,
    output logic jtag_tdi,
    input  logic jtag_tdo,
    input  logic jtag_tdo_en
);

  localparam int unsigned IrLength = 4;
  localparam int unsigned MaxDrLength = 80;

  int unsigned scans;
  int unsigned tdo_en_errors;

  initial begin
    jtag_tms = 1'b1;
    jtag_tdi = 1'b0;
  end

  // ==========================================================================
  // TAP steps
  // ==========================================================================

  // TMS and TDI change on the falling edge and TDO is sampled on the rising
  // edge, half a period after the TAP has moved it.
  task automatic step(input logic tms, input logic tdi, output logic tdo);
    /*verilator no_inline_task*/
    @(negedge tck);
    jtag_tms = tms;
    jtag_tdi = tdi;
    @(posedge tck);
    tdo = jtag_tdo;
  endtask

  task automatic idle(input int unsigned cycles);
    /*verilator no_inline_task*/
    logic unused;

    for (int k = 0; k < cycles; k++) step(1'b0, 1'b0, unused);
  endtask

  task automatic reset_tap();
    /*verilator no_inline_task*/
    logic unused;

    for (int k = 0; k < 6; k++) step(1'b1, 1'b0, unused);
    step(1'b0, 1'b0, unused);
  endtask

  // From Run-Test/Idle through one shift back to Run-Test/Idle
  task automatic scan(input bit ir, input int unsigned length,
                      input logic [MaxDrLength-1:0] data_in,
                      output logic [MaxDrLength-1:0] data_out);
    /*verilator no_inline_task*/
    logic tdo;

    data_out = '0;
    step(1'b1, 1'b0, tdo);
    if (ir) step(1'b1, 1'b0, tdo);
    step(1'b0, 1'b0, tdo);
    step(1'b0, 1'b0, tdo);
    for (int k = 0; k < length; k++) begin
      @(negedge tck);
      jtag_tms = (k == length - 1);
      jtag_tdi = data_in[k];
      @(posedge tck);
      if (!jtag_tdo_en) tdo_en_errors++;
      data_out[k] = jtag_tdo;
    end
    step(1'b1, 1'b0, tdo);
    step(1'b0, 1'b0, tdo);
    scans++;
  endtask

  task automatic load_ir(input logic [IrLength-1:0] code);
    /*verilator no_inline_task*/
    logic [MaxDrLength-1:0] unused;

    scan(1'b1, IrLength, MaxDrLength'(code), unused);
  endtask

  task automatic shift_dr(input int unsigned length, input logic [MaxDrLength-1:0] data_in,
                          output logic [MaxDrLength-1:0] data_out);
    /*verilator no_inline_task*/
    scan(1'b0, length, data_in, data_out);
  endtask

endmodule
