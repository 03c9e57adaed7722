// ============================================================================
// jlb_top.sv
// Japonica-LBIST subsystem top level
// ============================================================================

module jlb_top
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [31:0] RepairBaseReset = '0,
    parameter logic [ 3:0] RepairAutoReset = '0,
    parameter logic [ 3:0] ScanEnOneCycle  = 4'hF
) (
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
    input  logic [NumDomains-1:0]                dom_pwr_on,
    // memory test bus and repair chains
    output logic [NumDomains-1:0]                dom_mem_test_en,
    output logic [NumDomains-1:0][  MemIdxW-1:0] dom_mem_sel,
    output logic [NumDomains-1:0][ MemAddrW-1:0] dom_mem_addr,
    output logic [NumDomains-1:0]                dom_mem_we,
    output logic [NumDomains-1:0]                dom_mem_re,
    output logic [NumDomains-1:0][ MemDataW-1:0] dom_mem_wdata,
    input  logic [NumDomains-1:0][ MemDataW-1:0] dom_mem_rdata,
    output logic [NumDomains-1:0]                dom_rep_shift,
    output logic [NumDomains-1:0]                dom_rep_update,
    output logic [NumDomains-1:0]                dom_rep_si,
    input  logic [NumDomains-1:0]                dom_rep_so,
    output logic [NumDomains-1:0]                dom_repair_done,
    input  logic                                 fuse_shadow_valid
);

  // ==========================================================================
  // Resets and trigger synchronizers
  // ==========================================================================

  logic       ctrl_rst_async_n;
  logic       ctrl_rst_n;
  logic [2:0] trigger_sync;

  assign ctrl_rst_async_n = por_n & rst_n;

  jlb_rst_sync u_ctrl_rst_sync (
      .clk        (clk),
      .rst_async_n(ctrl_rst_async_n),
      .rst_sync_n (ctrl_rst_n)
  );

  jlb_sync2 #(
      .Width     (3),
      .ResetValue(3'b000)
  ) u_trigger_sync (
      .clk     (clk),
      .rst_n   (ctrl_rst_n),
      .async_in({abort_req, key_off, key_on}),
      .sync_out(trigger_sync)
  );

  logic fuse_shadow_valid_sync;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_fuse_sync (
      .clk     (clk),
      .rst_n   (ctrl_rst_n),
      .async_in(fuse_shadow_valid),
      .sync_out(fuse_shadow_valid_sync)
  );

  // ==========================================================================
  // Registers and scheduler
  // ==========================================================================

  host_cfg_t                                    regs_host_cfg;
  logic                                         host_regs_inject_done_p;
  logic                                         host_regs_undeliverable_p;
  logic            [ NumDomains-1:0]            host_regs_link_error_p;
  logic            [ NumDomains-1:0]            host_regs_power_fail_p;

  sched_cfg_t                                   regs_sched_cfg;
  logic                                         regs_sched_sw_start_p;
  logic                                         regs_sched_sw_abort_p;
  sched_state_t                                 sched_regs_state;
  logic                                         sched_regs_start_refused_p;
  logic                                         sched_regs_overrun_p;
  logic                                         sched_regs_prog_end_p;
  prog_result_e                                 sched_regs_prog_result;
  logic                                         sched_regs_prog_alarm_p;
  logic                                         sched_regs_verdict_p;
  logic            [    DomIdxW-1:0]            sched_regs_verdict_domain;
  verdict_e                                     sched_regs_verdict;
  logic                                         sched_regs_fail_valid_p;
  fail_log_entry_t                              sched_regs_fail;
  logic            [  NumChains-1:0]            sched_regs_chain;
  logic                                         sched_regs_axi_error_p;
  logic                                         sched_regs_axi_stray_p;

  logic            [NumChannels-1:0]            chan_host_req_valid;
  logic            [NumChannels-1:0]            chan_host_req_last;
  logic            [NumChannels-1:0][RingW-1:0] chan_host_req_data;
  logic            [NumChannels-1:0]            host_chan_req_ready;
  logic            [NumChannels-1:0]            host_chan_cpl_valid;
  chan_cpl_t       [NumChannels-1:0]            host_chan_cpl;
  logic            [ NumDomains-1:0]            host_sched_status_valid;
  status_word_t    [ NumDomains-1:0]            host_sched_status;
  logic            [ NumDomains-1:0]            host_sched_idle;

  logic            [ NumDomains-1:0]            sched_ep_abort;
  logic            [ NumDomains-1:0]            ep_sched_idle;
  logic            [ NumDomains-1:0]            dom_pwr_on_sync;

  logic                                         auth_sched_relock_p;
  logic                                         auth_regs_unlocked;
  logic                                         auth_regs_lockout;
  logic            [            1:0]            auth_regs_fail_count;

  logic            [ NumDomains-1:0]            regs_sched_repair_req_p;
  logic            [ NumDomains-1:0]            sched_regs_repair_pending;
  logic                                         sched_regs_repair_p;
  logic            [    DomIdxW-1:0]            sched_regs_repair_domain;
  verdict_e                                     sched_regs_repair_verdict;
  logic                                         sched_regs_mem_flags_p;
  logic            [    DomIdxW-1:0]            sched_regs_mem_flags_domain;
  logic            [NumMemories-1:0]            sched_regs_mem_flags;
  logic            [ NumDomains-1:0]            sched_regs_mem_flags_clear_p;
  logic            [ NumDomains-1:0]            sched_regs_power_return_p;
  group_status_t                                sched_regs_group_status;
  logic                                         sched_regs_launch_skip_p;
  logic                                         group_host_req_valid;
  logic                                         group_host_req_last;
  logic            [      RingW-1:0]            group_host_req_data;
  logic                                         host_group_req_ready;
  logic                                         host_group_cpl_valid;
  chan_cpl_t                                    host_group_cpl;
  logic                                         host_sched_group_idle;
  logic                                         host_regs_group_link_error_p;

  jlb_regs #(
      .RepairBaseReset(RepairBaseReset),
      .RepairAutoReset(RepairAutoReset),
      .ScanEnOneCycle (ScanEnOneCycle)
  ) u_regs (
      .clk                         (clk),
      .rst_n                       (ctrl_rst_n),
      .apb_psel                    (apb_psel),
      .apb_penable                 (apb_penable),
      .apb_pwrite                  (apb_pwrite),
      .apb_paddr                   (apb_paddr),
      .apb_pwdata                  (apb_pwdata),
      .apb_pstrb                   (apb_pstrb),
      .apb_pprot                   (apb_pprot),
      .apb_prdata                  (apb_prdata),
      .apb_pready                  (apb_pready),
      .apb_pslverr                 (apb_pslverr),
      .regs_host_cfg               (regs_host_cfg),
      .host_regs_inject_done_p     (host_regs_inject_done_p),
      .host_regs_undeliverable_p   (host_regs_undeliverable_p),
      .host_regs_link_error_p      (host_regs_link_error_p),
      .host_regs_power_fail_p      (host_regs_power_fail_p),
      .host_regs_group_link_error_p(host_regs_group_link_error_p),
      .regs_sched_cfg              (regs_sched_cfg),
      .regs_sched_sw_start_p       (regs_sched_sw_start_p),
      .regs_sched_sw_abort_p       (regs_sched_sw_abort_p),
      .sched_regs_state            (sched_regs_state),
      .sched_regs_start_refused_p  (sched_regs_start_refused_p),
      .sched_regs_overrun_p        (sched_regs_overrun_p),
      .sched_regs_prog_end_p       (sched_regs_prog_end_p),
      .sched_regs_prog_result      (sched_regs_prog_result),
      .sched_regs_prog_alarm_p     (sched_regs_prog_alarm_p),
      .sched_regs_verdict_p        (sched_regs_verdict_p),
      .sched_regs_verdict_domain   (sched_regs_verdict_domain),
      .sched_regs_verdict          (sched_regs_verdict),
      .sched_regs_fail_valid_p     (sched_regs_fail_valid_p),
      .sched_regs_fail             (sched_regs_fail),
      .sched_regs_chain            (sched_regs_chain),
      .sched_regs_axi_error_p      (sched_regs_axi_error_p),
      .sched_regs_axi_stray_p      (sched_regs_axi_stray_p),
      .auth_regs_unlocked          (auth_regs_unlocked),
      .auth_regs_lockout           (auth_regs_lockout),
      .auth_regs_fail_count        (auth_regs_fail_count),
      .regs_sched_repair_req_p     (regs_sched_repair_req_p),
      .sched_regs_repair_pending   (sched_regs_repair_pending),
      .sched_regs_repair_p         (sched_regs_repair_p),
      .sched_regs_repair_domain    (sched_regs_repair_domain),
      .sched_regs_repair_verdict   (sched_regs_repair_verdict),
      .sched_regs_mem_flags_p      (sched_regs_mem_flags_p),
      .sched_regs_mem_flags_domain (sched_regs_mem_flags_domain),
      .sched_regs_mem_flags        (sched_regs_mem_flags),
      .sched_regs_mem_flags_clear_p(sched_regs_mem_flags_clear_p),
      .sched_regs_power_return_p   (sched_regs_power_return_p),
      .sched_regs_group_status     (sched_regs_group_status),
      .sched_regs_launch_skip_p    (sched_regs_launch_skip_p),
      .dom_repair_done             (dom_repair_done),
      .irq                         (irq),
      .fc_alarm                    (fc_alarm)
  );

  jlb_sched #(
      .ScanEnOneCycle(ScanEnOneCycle)
  ) u_sched (
      .clk                         (clk),
      .rst_n                       (ctrl_rst_n),
      .por_n                       (por_n),
      .axi_arvalid                 (axi_arvalid),
      .axi_arready                 (axi_arready),
      .axi_arid                    (axi_arid),
      .axi_araddr                  (axi_araddr),
      .axi_arlen                   (axi_arlen),
      .axi_arsize                  (axi_arsize),
      .axi_arburst                 (axi_arburst),
      .axi_arlock                  (axi_arlock),
      .axi_arcache                 (axi_arcache),
      .axi_arprot                  (axi_arprot),
      .axi_arqos                   (axi_arqos),
      .axi_rvalid                  (axi_rvalid),
      .axi_rready                  (axi_rready),
      .axi_rid                     (axi_rid),
      .axi_rdata                   (axi_rdata),
      .axi_rresp                   (axi_rresp),
      .axi_rlast                   (axi_rlast),
      .chan_host_req_valid         (chan_host_req_valid[NumDomains-1:0]),
      .chan_host_req_last          (chan_host_req_last[NumDomains-1:0]),
      .chan_host_req_data          (chan_host_req_data[NumDomains-1:0]),
      .host_chan_req_ready         (host_chan_req_ready[NumDomains-1:0]),
      .host_chan_cpl_valid         (host_chan_cpl_valid[NumDomains-1:0]),
      .host_chan_cpl               (host_chan_cpl[NumDomains-1:0]),
      .host_sched_status_valid     (host_sched_status_valid),
      .host_sched_status           (host_sched_status),
      .host_sched_idle             (host_sched_idle),
      .group_host_req_valid        (group_host_req_valid),
      .group_host_req_last         (group_host_req_last),
      .group_host_req_data         (group_host_req_data),
      .host_group_req_ready        (host_group_req_ready),
      .host_group_cpl_valid        (host_group_cpl_valid),
      .host_group_cpl              (host_group_cpl),
      .host_sched_group_idle       (host_sched_group_idle),
      .sched_ep_abort              (sched_ep_abort),
      .ep_sched_idle               (ep_sched_idle),
      .dom_pwr_on                  (dom_pwr_on_sync),
      .key_on                      (trigger_sync[0]),
      .key_off                     (trigger_sync[1]),
      .abort_req                   (trigger_sync[2]),
      .auth_sched_relock_p         (auth_sched_relock_p),
      .regs_sched_cfg              (regs_sched_cfg),
      .regs_sched_sw_start_p       (regs_sched_sw_start_p),
      .regs_sched_sw_abort_p       (regs_sched_sw_abort_p),
      .sched_regs_state            (sched_regs_state),
      .sched_regs_start_refused_p  (sched_regs_start_refused_p),
      .sched_regs_overrun_p        (sched_regs_overrun_p),
      .sched_regs_prog_end_p       (sched_regs_prog_end_p),
      .sched_regs_prog_result      (sched_regs_prog_result),
      .sched_regs_prog_alarm_p     (sched_regs_prog_alarm_p),
      .sched_regs_verdict_p        (sched_regs_verdict_p),
      .sched_regs_verdict_domain   (sched_regs_verdict_domain),
      .sched_regs_verdict          (sched_regs_verdict),
      .sched_regs_fail_valid_p     (sched_regs_fail_valid_p),
      .sched_regs_fail             (sched_regs_fail),
      .sched_regs_chain            (sched_regs_chain),
      .sched_regs_axi_error_p      (sched_regs_axi_error_p),
      .sched_regs_axi_stray_p      (sched_regs_axi_stray_p),
      .dom_repair_done             (dom_repair_done),
      .fuse_shadow_valid           (fuse_shadow_valid_sync),
      .regs_sched_repair_req_p     (regs_sched_repair_req_p),
      .sched_regs_repair_pending   (sched_regs_repair_pending),
      .sched_regs_repair_p         (sched_regs_repair_p),
      .sched_regs_repair_domain    (sched_regs_repair_domain),
      .sched_regs_repair_verdict   (sched_regs_repair_verdict),
      .sched_regs_mem_flags_p      (sched_regs_mem_flags_p),
      .sched_regs_mem_flags_domain (sched_regs_mem_flags_domain),
      .sched_regs_mem_flags        (sched_regs_mem_flags),
      .sched_regs_mem_flags_clear_p(sched_regs_mem_flags_clear_p),
      .sched_regs_power_return_p   (sched_regs_power_return_p),
      .sched_regs_group_status     (sched_regs_group_status),
      .sched_regs_launch_skip_p    (sched_regs_launch_skip_p),
      .fc_event_valid              (fc_event_valid),
      .fc_event_domain             (fc_event_domain),
      .fc_event_verdict            (fc_event_verdict)
  );

  // ==========================================================================
  // Test access port and unlock engine
  // ==========================================================================

  jlb_auth u_auth (
      .clk                 (clk),
      .rst_n               (ctrl_rst_n),
      .por_n               (por_n),
      .tck                 (tck),
      .trst_n              (trst_n),
      .jtag_tms            (jtag_tms),
      .jtag_tdi            (jtag_tdi),
      .jtag_tdo            (jtag_tdo),
      .jtag_tdo_en         (jtag_tdo_en),
      .trng_valid          (trng_valid),
      .trng_ready          (trng_ready),
      .trng_data           (trng_data),
      .otp_key_valid       (otp_key_valid),
      .otp_key             (otp_key),
      .auth_host_req_valid (chan_host_req_valid[ExtChannel]),
      .auth_host_req_last  (chan_host_req_last[ExtChannel]),
      .auth_host_req_data  (chan_host_req_data[ExtChannel]),
      .host_auth_req_ready (host_chan_req_ready[ExtChannel]),
      .host_auth_cpl_valid (host_chan_cpl_valid[ExtChannel]),
      .host_auth_cpl       (host_chan_cpl[ExtChannel]),
      .sched_auth_busy     (sched_regs_state.busy),
      .auth_sched_relock_p (auth_sched_relock_p),
      .auth_regs_unlocked  (auth_regs_unlocked),
      .auth_regs_lockout   (auth_regs_lockout),
      .auth_regs_fail_count(auth_regs_fail_count)
  );

  // ==========================================================================
  // Ring host and domain clusters
  // ==========================================================================

  ring_flit_t [NumDomains:0] ring_flit;

  jlb_snet_host u_host (
      .clk                         (clk),
      .rst_n                       (ctrl_rst_n),
      .regs_host_cfg               (regs_host_cfg),
      .host_regs_inject_done_p     (host_regs_inject_done_p),
      .host_regs_undeliverable_p   (host_regs_undeliverable_p),
      .host_regs_link_error_p      (host_regs_link_error_p),
      .host_regs_power_fail_p      (host_regs_power_fail_p),
      .host_regs_group_link_error_p(host_regs_group_link_error_p),
      .dom_pwr_on                  (dom_pwr_on_sync),
      .chan_host_req_valid         (chan_host_req_valid),
      .chan_host_req_last          (chan_host_req_last),
      .chan_host_req_data          (chan_host_req_data),
      .host_chan_req_ready         (host_chan_req_ready),
      .host_chan_cpl_valid         (host_chan_cpl_valid),
      .host_chan_cpl               (host_chan_cpl),
      .host_sched_status_valid     (host_sched_status_valid),
      .host_sched_status           (host_sched_status),
      .host_sched_idle             (host_sched_idle),
      .host_sched_group_idle       (host_sched_group_idle),
      .host_ring_flit              (ring_flit[0]),
      .ring_host_flit              (ring_flit[NumDomains])
  );

  // Group channel
  assign chan_host_req_valid[GroupChannel] = group_host_req_valid;
  assign chan_host_req_last[GroupChannel]  = group_host_req_last;
  assign chan_host_req_data[GroupChannel]  = group_host_req_data;
  assign host_group_req_ready              = host_chan_req_ready[GroupChannel];
  assign host_group_cpl_valid              = host_chan_cpl_valid[GroupChannel];
  assign host_group_cpl                    = host_chan_cpl[GroupChannel];

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain
    jlb_domain #(
        .DomainId      (NodeW'(domain)),
        .ScanEnOneCycle(ScanEnOneCycle[domain])
    ) u_domain (
        .clk             (clk),
        .rst_n           (ctrl_rst_n),
        .por_n           (por_n),
        .dom_pwr_on_async(dom_pwr_on[domain]),
        .ring_in_flit    (ring_flit[domain]),
        .ring_out_flit   (ring_flit[domain+1]),
        .sched_ep_abort  (sched_ep_abort[domain]),
        .ep_sched_idle   (ep_sched_idle[domain]),
        .dom_pwr_on_sync (dom_pwr_on_sync[domain]),
        .dom_scan_in     (dom_scan_in[domain]),
        .dom_scan_out    (dom_scan_out[domain]),
        .dom_scan_en     (dom_scan_en[domain]),
        .dom_clk_en      (dom_clk_en[domain]),
        .dom_iso_req     (dom_iso_req[domain]),
        .dom_rst_req     (dom_rst_req[domain]),
        .dom_iso_ack     (dom_iso_ack[domain]),
        .dom_rst_ack     (dom_rst_ack[domain]),
        .dom_mem_test_en (dom_mem_test_en[domain]),
        .dom_mem_sel     (dom_mem_sel[domain]),
        .dom_mem_addr    (dom_mem_addr[domain]),
        .dom_mem_we      (dom_mem_we[domain]),
        .dom_mem_re      (dom_mem_re[domain]),
        .dom_mem_wdata   (dom_mem_wdata[domain]),
        .dom_mem_rdata   (dom_mem_rdata[domain]),
        .dom_rep_shift   (dom_rep_shift[domain]),
        .dom_rep_update  (dom_rep_update[domain]),
        .dom_rep_si      (dom_rep_si[domain]),
        .dom_rep_so      (dom_rep_so[domain]),
        .dom_repair_done (dom_repair_done[domain])
    );
  end

endmodule
