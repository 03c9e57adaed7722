// ============================================================================
// tb_gl_reset.sv
// Control outputs of the netlist known after reset
// ============================================================================

`timescale 1ns / 1ps

module tb_gl_reset;

  import jlb_pkg::*;
  import jlb_sched_pkg::*;

  // ==========================================================================
  // Timing
  // ==========================================================================

  localparam real ClkHalf = 1.111;
  localparam real TckHalf = 10.0;
  localparam int unsigned StartCycles = 4;
  localparam int unsigned ResetCycles = 40;
  localparam int unsigned CheckCycles = 200;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic clk;
  logic tck;
  logic por_n;
  logic rst_n;
  logic trst_n;

`define JLB_TB_IN(type, name) type name;
`define JLB_TB_OUT(type, name) type name;
`include "jlb_tb_device_ports.svh"
`undef JLB_TB_IN
`undef JLB_TB_OUT

  jlb_gl_top u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TckHalf) tck = ~tck;
  end

  // ==========================================================================
  // Idle inputs
  // ==========================================================================

  // Every input holds a known idle value, so an X at an output can only come
  // from a flop that the resets leave unknown. TMS is high, which keeps the
  // TAP in Test-Logic-Reset.
  initial begin
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    apb_pwrite    = 1'b0;
    apb_paddr     = '0;
    apb_pwdata    = '0;
    apb_pstrb     = '0;
    apb_pprot     = '0;
    axi_arready   = 1'b0;
    axi_rvalid    = 1'b0;
    axi_rid       = '0;
    axi_rdata     = '0;
    axi_rresp     = '0;
    axi_rlast     = 1'b0;
    jtag_tms      = 1'b1;
    jtag_tdi      = 1'b0;
    trng_valid    = 1'b0;
    trng_data     = '0;
    otp_key_valid = 1'b0;
    otp_key       = '0;
    key_on        = 1'b0;
    key_off       = 1'b0;
    abort_req     = 1'b0;
    dom_scan_out  = '0;
    dom_iso_ack   = '0;
    dom_rst_ack   = '0;
    dom_pwr_on    = '1;
  end

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  localparam int unsigned NumControls = 15;

  string         control_name [NumControls];
  logic   [15:0] control_value[NumControls];
  longint        first_x      [NumControls];

  // TDO counts only while it is driven
  always_comb begin
    control_value[0]  = 16'(dom_scan_en);
    control_value[1]  = 16'(dom_clk_en);
    control_value[2]  = 16'(dom_iso_req);
    control_value[3]  = 16'(dom_rst_req);
    control_value[4]  = 16'(apb_pready);
    control_value[5]  = 16'(apb_pslverr);
    control_value[6]  = 16'(axi_arvalid);
    control_value[7]  = 16'(axi_rready);
    control_value[8]  = 16'(trng_ready);
    control_value[9]  = 16'(jtag_tdo_en);
    control_value[10] = jtag_tdo_en === 1'b1 ? 16'(jtag_tdo) : 16'h0;
    control_value[11] = 16'(fc_event_valid);
    control_value[12] = fc_event_valid === 1'b1 ? 16'({fc_event_domain, fc_event_verdict}) : 16'h0;
    control_value[13] = 16'(fc_alarm);
    control_value[14] = 16'(irq);
  end

  initial begin
    control_name = '{
        "dom_scan_en",
        "dom_clk_en",
        "dom_iso_req",
        "dom_rst_req",
        "apb_pready",
        "apb_pslverr",
        "axi_arvalid",
        "axi_rready",
        "trng_ready",
        "jtag_tdo_en",
        "jtag_tdo",
        "fc_event_valid",
        "fc_event_domain/verdict",
        "fc_alarm",
        "irq"
    };
    foreach (first_x[i]) first_x[i] = -1;
  end

  // ==========================================================================
  // Resets and checks
  // ==========================================================================

  bit     checking;
  bit     start_unknown;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Sampled on both clocks, so a TAP output is seen on tck edges as well
  task automatic sample();
    if (!checking) begin
      for (int i = 0; i < NumControls; i++) begin
        if ($isunknown(control_value[i])) start_unknown = 1'b1;
      end
      return;
    end
    for (int i = 0; i < NumControls; i++) begin
      if ($isunknown(control_value[i]) && first_x[i] < 0) begin
        first_x[i] = cycle;
        $display("X at %s = %b, %0d clk cycles after reset", control_name[i], control_value[i],
                 cycle);
      end
    end
  endtask

  always @(negedge clk) sample();
  always @(negedge tck) sample();

  initial begin
    int failures;

    // A few cycles with the resets off first show that the flops start unknown
    cycle = 0;
    por_n = 1'b1;
    rst_n = 1'b1;
    trst_n = 1'b1;
    repeat (StartCycles) @(negedge clk);
    por_n  = 1'b0;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);

    // Release in the usual order: power-on, then the controller, then TAP
    por_n = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk);
    cycle = 0;
    checking = 1'b1;
    repeat (CheckCycles) @(negedge clk);

    failures = 0;
    for (int i = 0; i < NumControls; i++) begin
      if (first_x[i] >= 0) failures++;
      $display("MEASURE control=%s known=%0d", control_name[i], first_x[i] < 0);
    end
    if (!start_unknown) $display("TEST FAILED: no control output was unknown before reset");
    else if (failures != 0) $display("TEST FAILED: %0d control outputs unknown after reset", failures);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
