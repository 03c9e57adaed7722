// =============================================================================
// tb_ring_host.svh
// Ring host and its channel signals
// =============================================================================

// Included after tb_ring_clock.svh. The bench drives regs_host_cfg.

host_cfg_t                                 host_cfg;
host_cfg_t                                 regs_host_cfg;
logic                                      host_regs_inject_done_p;
logic                                      host_regs_undeliverable_p;
logic         [ NumDomains-1:0]            host_regs_link_error_p;
logic         [ NumDomains-1:0]            host_regs_power_fail_p;
logic                                      host_regs_group_link_error_p;
logic         [NumChannels-1:0]            chan_host_req_valid;
logic         [NumChannels-1:0]            chan_host_req_last;
logic         [NumChannels-1:0][RingW-1:0] chan_host_req_data;
logic         [NumChannels-1:0]            host_chan_req_ready;
logic         [NumChannels-1:0]            host_chan_cpl_valid;
chan_cpl_t    [NumChannels-1:0]            host_chan_cpl;
logic         [ NumDomains-1:0]            host_sched_status_valid;
status_word_t [ NumDomains-1:0]            host_sched_status;
logic         [ NumDomains-1:0]            host_sched_idle;
logic                                      host_sched_group_idle;

jlb_snet_host u_host (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .regs_host_cfg               (regs_host_cfg),
    .host_regs_inject_done_p     (host_regs_inject_done_p),
    .host_regs_undeliverable_p   (host_regs_undeliverable_p),
    .host_regs_link_error_p      (host_regs_link_error_p),
    .host_regs_power_fail_p      (host_regs_power_fail_p),
    .host_regs_group_link_error_p(host_regs_group_link_error_p),
    .dom_pwr_on                  (dom_pwr_on),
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
    .host_ring_flit              (link_raw[0]),
    .ring_host_flit              (link_out[ReturnLink])
);
