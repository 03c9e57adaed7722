// =============================================================================
// jlb_snet_host_ports.svh
// Ring host register and scheduler side ports
// =============================================================================

// The includer defines HOST_PORT(direction, kind, name) as a port or a signal
// declaration. The clock, reset, power flags, request channels and ring flits
// are declared by the includer, because benches and wrappers drive them
// differently.

`HOST_PORT(input,  host_cfg_t,                                 regs_host_cfg)
`HOST_PORT(output, logic,                                      host_regs_inject_done_p)
`HOST_PORT(output, logic,                                      host_regs_undeliverable_p)
`HOST_PORT(output, logic         [ NumDomains-1:0],            host_regs_link_error_p)
`HOST_PORT(output, logic         [ NumDomains-1:0],            host_regs_power_fail_p)
`HOST_PORT(output, logic,                                      host_regs_group_link_error_p)
`HOST_PORT(output, logic         [NumChannels-1:0],            host_chan_req_ready)
`HOST_PORT(output, logic         [NumChannels-1:0],            host_chan_cpl_valid)
`HOST_PORT(output, chan_cpl_t    [NumChannels-1:0],            host_chan_cpl)
`HOST_PORT(output, logic         [ NumDomains-1:0],            host_sched_status_valid)
`HOST_PORT(output, status_word_t [ NumDomains-1:0],            host_sched_status)
`HOST_PORT(output, logic         [ NumDomains-1:0],            host_sched_idle)
`HOST_PORT(output, logic,                                      host_sched_group_idle)
