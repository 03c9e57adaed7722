// ============================================================================
// jlb_tb_device_ports.svh
// Ports of jlb_top apart from clocks and resets
// ============================================================================

// Every line expands JLB_TB_IN or JLB_TB_OUT with the type and name of one
// port, so the including file defines both macros first. Names and types must
// match jlb_top, because the benches connect the device by name (.*). The
// scope needs jlb_pkg and jlb_sched_pkg.

// APB4 target
`JLB_TB_IN (logic,                                 apb_psel)
`JLB_TB_IN (logic,                                 apb_penable)
`JLB_TB_IN (logic,                                 apb_pwrite)
`JLB_TB_IN (logic [11:0],                          apb_paddr)
`JLB_TB_IN (logic [31:0],                          apb_pwdata)
`JLB_TB_IN (logic [3:0],                           apb_pstrb)
`JLB_TB_IN (logic [2:0],                           apb_pprot)
`JLB_TB_OUT(logic [31:0],                          apb_prdata)
`JLB_TB_OUT(logic,                                 apb_pready)
`JLB_TB_OUT(logic,                                 apb_pslverr)

// AXI4 read manager
`JLB_TB_OUT(logic,                                 axi_arvalid)
`JLB_TB_IN (logic,                                 axi_arready)
`JLB_TB_OUT(logic [AxiIdW-1:0],                    axi_arid)
`JLB_TB_OUT(logic [AxiAddrW-1:0],                  axi_araddr)
`JLB_TB_OUT(logic [7:0],                           axi_arlen)
`JLB_TB_OUT(logic [2:0],                           axi_arsize)
`JLB_TB_OUT(logic [1:0],                           axi_arburst)
`JLB_TB_OUT(logic,                                 axi_arlock)
`JLB_TB_OUT(logic [3:0],                           axi_arcache)
`JLB_TB_OUT(logic [2:0],                           axi_arprot)
`JLB_TB_OUT(logic [3:0],                           axi_arqos)
`JLB_TB_IN (logic,                                 axi_rvalid)
`JLB_TB_OUT(logic,                                 axi_rready)
`JLB_TB_IN (logic [AxiIdW-1:0],                    axi_rid)
`JLB_TB_IN (logic [AxiDataW-1:0],                  axi_rdata)
`JLB_TB_IN (logic [1:0],                           axi_rresp)
`JLB_TB_IN (logic,                                 axi_rlast)

// JTAG
`JLB_TB_IN (logic,                                 jtag_tms)
`JLB_TB_IN (logic,                                 jtag_tdi)
`JLB_TB_OUT(logic,                                 jtag_tdo)
`JLB_TB_OUT(logic,                                 jtag_tdo_en)

// TRNG and OTP
`JLB_TB_IN (logic,                                 trng_valid)
`JLB_TB_OUT(logic,                                 trng_ready)
`JLB_TB_IN (logic [63:0],                          trng_data)
`JLB_TB_IN (logic,                                 otp_key_valid)
`JLB_TB_IN (logic [79:0],                          otp_key)

// Triggers
`JLB_TB_IN (logic,                                 key_on)
`JLB_TB_IN (logic,                                 key_off)
`JLB_TB_IN (logic,                                 abort_req)

// Fault collector and interrupt
`JLB_TB_OUT(logic,                                 fc_event_valid)
`JLB_TB_OUT(logic [DomIdxW-1:0],                   fc_event_domain)
`JLB_TB_OUT(logic [2:0],                           fc_event_verdict)
`JLB_TB_OUT(logic,                                 fc_alarm)
`JLB_TB_OUT(logic,                                 irq)

// Scan domains
`JLB_TB_OUT(logic [NumDomains-1:0][NumChains-1:0], dom_scan_in)
`JLB_TB_IN (logic [NumDomains-1:0][NumChains-1:0], dom_scan_out)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_scan_en)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_clk_en)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_iso_req)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_rst_req)
`JLB_TB_IN (logic [NumDomains-1:0],                dom_iso_ack)
`JLB_TB_IN (logic [NumDomains-1:0],                dom_rst_ack)
`JLB_TB_IN (logic [NumDomains-1:0],                dom_pwr_on)

// Memory collars, repair chains and fuse shadow
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_mem_test_en)
`JLB_TB_OUT(logic [NumDomains-1:0][MemIdxW-1:0],   dom_mem_sel)
`JLB_TB_OUT(logic [NumDomains-1:0][MemAddrW-1:0],  dom_mem_addr)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_mem_we)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_mem_re)
`JLB_TB_OUT(logic [NumDomains-1:0][MemDataW-1:0],  dom_mem_wdata)
`JLB_TB_IN (logic [NumDomains-1:0][MemDataW-1:0],  dom_mem_rdata)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_rep_shift)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_rep_update)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_rep_si)
`JLB_TB_IN (logic [NumDomains-1:0],                dom_rep_so)
`JLB_TB_OUT(logic [NumDomains-1:0],                dom_repair_done)
`JLB_TB_IN (logic,                                 fuse_shadow_valid)
