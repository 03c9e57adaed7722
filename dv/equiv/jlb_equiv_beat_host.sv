// ============================================================================
// jlb_equiv_beat_host.sv
// Beat senders and ring host, wired as in the top level
// ============================================================================

// The four session contexts and the group context each drive one request
// channel of the ring host through their own beat sender. The inputs of the
// senders and of the host are left free, and every sender output that stays
// inside the scheduler is a port, so the rest of the scheduler and the top
// level are covered whatever they drive.
module jlb_equiv_beat_host
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // beat senders, one for each domain and the last for the group
    input  logic         [   NumDomains:0]       ctx_tx_start,
    input  pkt_kind_e    [   NumDomains:0]       ctx_tx_start_kind,
    input  chan_cmd_t    [   NumDomains:0]       ctx_tx_start_cmd,
    input  logic         [   NumDomains:0][ 4:0] ctx_tx_start_payload,
    input  logic         [   NumDomains:0][31:0] ctx_tx_beat_data,
    input  logic         [   NumDomains:0]       ctx_tx_cpl_owed,
    output logic         [   NumDomains:0]       tx_ctx_ready,
    output logic         [   NumDomains:0]       tx_ctx_idle,
    output logic         [   NumDomains:0]       tx_ctx_active,
    output pkt_kind_e    [   NumDomains:0]       tx_ctx_kind,
    output logic         [   NumDomains:0][ 4:0] tx_ctx_beat,
    output logic         [   NumDomains:0]       tx_ctx_seed_pop,
    output logic         [   NumDomains:0]       tx_ctx_golden_pop,
    output logic         [   NumDomains:0]       tx_host_req_valid,
    output logic         [   NumDomains:0][31:0] tx_host_req_data,
    // ring host
    input  logic         [ NumDomains-1:0]       dom_pwr_on,
    output ring_flit_t                           host_ring_flit,
    input  ring_flit_t                           ring_host_flit,
`define HOST_PORT(direction, kind, name) direction kind name,
`include "jlb_snet_host_ports.svh"
`undef HOST_PORT
    // unlock engine channel
    input  logic                                 auth_host_req_valid,
    input  logic                                 auth_host_req_last,
    input  logic         [           31:0]       auth_host_req_data
);

  logic [NumChannels-1:0]       chan_host_req_valid;
  logic [NumChannels-1:0]       chan_host_req_last;
  logic [NumChannels-1:0][31:0] chan_host_req_data;
  logic [   NumDomains:0]       tx_host_req_last;

  // Beat senders
  for (genvar sender = 0; sender <= NumDomains; sender++) begin : g_tx
    localparam int unsigned Channel = (sender == NumDomains) ? GroupChannel : sender;

    jlb_sched_beat_tx u_tx (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctx_tx_start        (ctx_tx_start[sender]),
        .ctx_tx_start_kind   (ctx_tx_start_kind[sender]),
        .ctx_tx_start_cmd    (ctx_tx_start_cmd[sender]),
        .ctx_tx_start_payload(ctx_tx_start_payload[sender]),
        .ctx_tx_beat_data    (ctx_tx_beat_data[sender]),
        .ctx_tx_cpl_owed     (ctx_tx_cpl_owed[sender]),
        .tx_ctx_ready        (tx_ctx_ready[sender]),
        .tx_ctx_idle         (tx_ctx_idle[sender]),
        .tx_ctx_active       (tx_ctx_active[sender]),
        .tx_ctx_kind         (tx_ctx_kind[sender]),
        .tx_ctx_beat         (tx_ctx_beat[sender]),
        .tx_ctx_seed_pop     (tx_ctx_seed_pop[sender]),
        .tx_ctx_golden_pop   (tx_ctx_golden_pop[sender]),
        .tx_host_req_valid   (tx_host_req_valid[sender]),
        .tx_host_req_last    (tx_host_req_last[sender]),
        .tx_host_req_data    (tx_host_req_data[sender]),
        .host_tx_req_ready   (host_chan_req_ready[Channel])
    );

    assign chan_host_req_valid[Channel] = tx_host_req_valid[sender];
    assign chan_host_req_last[Channel]  = tx_host_req_last[sender];
    assign chan_host_req_data[Channel]  = tx_host_req_data[sender];
  end

  // Unlock engine channel
  assign chan_host_req_valid[ExtChannel] = auth_host_req_valid;
  assign chan_host_req_last[ExtChannel]  = auth_host_req_last;
  assign chan_host_req_data[ExtChannel]  = auth_host_req_data;

  jlb_snet_host u_host (.*);

endmodule
