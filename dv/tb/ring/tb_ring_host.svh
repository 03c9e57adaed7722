// =============================================================================
// tb_ring_host.svh
// Ring host and its channel signals
// =============================================================================

// Included after tb_ring_clock.svh. The bench drives regs_host_cfg.

host_cfg_t                                 host_cfg;
logic         [NumChannels-1:0]            chan_host_req_valid;
logic         [NumChannels-1:0]            chan_host_req_last;
logic         [NumChannels-1:0][RingW-1:0] chan_host_req_data;

`define HOST_PORT(direction, kind, name) kind name;
`include "jlb_snet_host_ports.svh"
`undef HOST_PORT

jlb_snet_host u_host (
    .*,
    .host_ring_flit(link_raw[0]),
    .ring_host_flit(link_out[ReturnLink])
);
