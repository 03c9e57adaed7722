// ============================================================================
// jlb_gl_top.sv
// Netlist wrapper with the probe points of the top testbench
// ============================================================================

// The top testbench watches a few nets inside the host, the scheduler and the
// ring nodes. A flat netlist has none of them, so this wrapper stands in for
// jlb_top and offers them as idle signals. Only test cases that leave the
// link, channel, status-flip and budget-race probes off can run against it.

module jlb_top
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 tck,
    input  logic                                 por_n,
    input  logic                                 rst_n,
    input  logic                                 trst_n,
    // APB4 target
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [          11:0]                apb_paddr,
    input  logic [          31:0]                apb_pwdata,
    input  logic [           3:0]                apb_pstrb,
    input  logic [           2:0]                apb_pprot,
    output logic [          31:0]                apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    // AXI4 read manager
    output logic                                 axi_arvalid,
    input  logic                                 axi_arready,
    output logic [    AxiIdW-1:0]                axi_arid,
    output logic [  AxiAddrW-1:0]                axi_araddr,
    output logic [           7:0]                axi_arlen,
    output logic [           2:0]                axi_arsize,
    output logic [           1:0]                axi_arburst,
    output logic                                 axi_arlock,
    output logic [           3:0]                axi_arcache,
    output logic [           2:0]                axi_arprot,
    output logic [           3:0]                axi_arqos,
    input  logic                                 axi_rvalid,
    output logic                                 axi_rready,
    input  logic [    AxiIdW-1:0]                axi_rid,
    input  logic [  AxiDataW-1:0]                axi_rdata,
    input  logic [           1:0]                axi_rresp,
    input  logic                                 axi_rlast,
    // JTAG
    input  logic                                 jtag_tms,
    input  logic                                 jtag_tdi,
    output logic                                 jtag_tdo,
    output logic                                 jtag_tdo_en,
    // TRNG and OTP
    input  logic                                 trng_valid,
    output logic                                 trng_ready,
    input  logic [          63:0]                trng_data,
    input  logic                                 otp_key_valid,
    input  logic [          79:0]                otp_key,
    // triggers
    input  logic                                 key_on,
    input  logic                                 key_off,
    input  logic                                 abort_req,
    // fault collector and interrupt
    output logic                                 fc_event_valid,
    output logic [   DomIdxW-1:0]                fc_event_domain,
    output logic [           2:0]                fc_event_verdict,
    output logic                                 fc_alarm,
    output logic                                 irq,
    // scan domains
    output logic [NumDomains-1:0][NumChains-1:0] dom_scan_in,
    input  logic [NumDomains-1:0][NumChains-1:0] dom_scan_out,
    output logic [NumDomains-1:0]                dom_scan_en,
    output logic [NumDomains-1:0]                dom_clk_en,
    output logic [NumDomains-1:0]                dom_iso_req,
    output logic [NumDomains-1:0]                dom_rst_req,
    input  logic [NumDomains-1:0]                dom_iso_ack,
    input  logic [NumDomains-1:0]                dom_rst_ack,
    input  logic [NumDomains-1:0]                dom_pwr_on
);

  // ==========================================================================
  // Netlist
  // ==========================================================================

  jlb_top_netlist u_netlist (
      .clk              (clk),
      .tck              (tck),
      .por_n            (por_n),
      .rst_n            (rst_n),
      .trst_n           (trst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_arlock       (axi_arlock),
      .axi_arcache      (axi_arcache),
      .axi_arprot       (axi_arprot),
      .axi_arqos        (axi_arqos),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .jtag_tms         (jtag_tms),
      .jtag_tdi         (jtag_tdi),
      .jtag_tdo         (jtag_tdo),
      .jtag_tdo_en      (jtag_tdo_en),
      .trng_valid       (trng_valid),
      .trng_ready       (trng_ready),
      .trng_data        (trng_data),
      .otp_key_valid    (otp_key_valid),
      .otp_key          (otp_key),
      .key_on           (key_on),
      .key_off          (key_off),
      .abort_req        (abort_req),
      .fc_event_valid   (fc_event_valid),
      .fc_event_domain  (fc_event_domain),
      .fc_event_verdict (fc_event_verdict),
      .fc_alarm         (fc_alarm),
      .irq              (irq),
      .dom_scan_in      (dom_scan_in),
      .dom_scan_out     (dom_scan_out),
      .dom_scan_en      (dom_scan_en),
      .dom_clk_en       (dom_clk_en),
      .dom_iso_req      (dom_iso_req),
      .dom_rst_req      (dom_rst_req),
      .dom_iso_ack      (dom_iso_ack),
      .dom_rst_ack      (dom_rst_ack),
      .dom_pwr_on       (dom_pwr_on)
  );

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
