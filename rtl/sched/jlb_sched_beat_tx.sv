// ============================================================================
// jlb_sched_beat_tx.sv
// Request beat sender of the session and group contexts
// ============================================================================

module jlb_sched_beat_tx
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // next packet and its beats
    input  logic                  ctx_tx_start,
    input  pkt_kind_e             ctx_tx_start_kind,
    input  chan_cmd_t             ctx_tx_start_cmd,
    input  logic      [      4:0] ctx_tx_start_payload,
    input  logic      [RingW-1:0] ctx_tx_beat_data,
    input  logic                  ctx_tx_cpl_owed,
    output logic                  tx_ctx_ready,
    output logic                  tx_ctx_idle,
    output logic                  tx_ctx_active,
    output pkt_kind_e             tx_ctx_kind,
    output logic      [      4:0] tx_ctx_beat,
    output logic                  tx_ctx_seed_pop,
    output logic                  tx_ctx_golden_pop,
    // request channel
    output logic                  tx_host_req_valid,
    output logic                  tx_host_req_last,
    output logic      [RingW-1:0] tx_host_req_data,
    input  logic                  host_tx_req_ready
);

  localparam int unsigned BeatIndexW = 5;

  logic                       pkt_active_q;
  pkt_kind_e                  pkt_kind_q;
  logic      [BeatIndexW-1:0] pkt_beat_q;
  logic      [BeatIndexW-1:0] pkt_payload_q;
  logic                       req_load;
  logic                       beat_last;
  logic                       beat_send;

  assign req_load = !tx_host_req_valid || host_tx_req_ready;
  assign beat_last = (pkt_beat_q == pkt_payload_q);
  assign beat_send = req_load && pkt_active_q;

  assign tx_ctx_ready = req_load && !pkt_active_q;
  assign tx_ctx_idle  = !pkt_active_q && !tx_host_req_valid && !ctx_tx_cpl_owed;
  assign tx_ctx_active = pkt_active_q;
  assign tx_ctx_kind = pkt_kind_q;
  assign tx_ctx_beat = pkt_beat_q;

  // Queue pops
  assign tx_ctx_seed_pop = beat_send && (pkt_beat_q == BeatIndexW'(3)) &&
                           ((pkt_kind_q == PKT_SEED) || (pkt_kind_q == PKT_SEED_GOLDEN));
  assign tx_ctx_golden_pop = beat_send && beat_last &&
                             ((pkt_kind_q == PKT_GOLDEN) || (pkt_kind_q == PKT_SEED_GOLDEN));

  // Beat registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_host_req_valid <= 1'b0;
      tx_host_req_last  <= 1'b0;
      pkt_active_q      <= 1'b0;
      pkt_kind_q        <= PKT_CFG;
      pkt_beat_q        <= '0;
      pkt_payload_q     <= '0;
    end else if (req_load) begin
      if (pkt_active_q) begin
        tx_host_req_valid <= 1'b1;
        tx_host_req_last  <= beat_last;
        pkt_beat_q        <= pkt_beat_q + 1'b1;
        if (beat_last) pkt_active_q <= 1'b0;
      end else if (ctx_tx_start) begin
        tx_host_req_valid <= 1'b1;
        tx_host_req_last  <= (ctx_tx_start_payload == '0);
        pkt_active_q      <= (ctx_tx_start_payload != '0);
        pkt_kind_q        <= ctx_tx_start_kind;
        pkt_beat_q        <= BeatIndexW'(1);
        pkt_payload_q     <= ctx_tx_start_payload;
      end else begin
        tx_host_req_valid <= 1'b0;
        tx_host_req_last  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      if (pkt_active_q) tx_host_req_data <= ctx_tx_beat_data;
      else if (ctx_tx_start) tx_host_req_data <= ctx_tx_start_cmd;
    end
  end

endmodule
