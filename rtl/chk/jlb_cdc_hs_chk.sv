// ============================================================================
// jlb_cdc_hs_chk.sv
// Assertions for the handshake clock crossing
// ============================================================================

module jlb_cdc_hs_chk #(
    parameter int unsigned Width = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_ready,
    input logic             src_fire,
    input logic             src_run,
    input logic             src_closing,
    input logic             src_req,
    input logic             src_ack,
    input logic             src_open,
    input logic [Width-1:0] src_hold_data,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic [Width-1:0] dst_data,
    input logic             dst_capture,
    input logic             dst_run_next,
    input logic             dst_going_idle,
    input logic             dst_req,
    input logic             dst_ack
);

  // ==========================================================================
  // Source side
  // ==========================================================================

  // High from a reset until the first edge after its release. Properties use
  // it instead of sampling the reset, which stays purely asynchronous.
  logic src_in_reset_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_in_reset_q <= 1'b1;
    end else begin
      src_in_reset_q <= 1'b0;
    end
  end

  logic src_loaded_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_loaded_q <= 1'b0;
    end else if (src_fire) begin
      src_loaded_q <= 1'b1;
    end
  end

  a_src_reset_values :
  assert property (@(posedge src_clk) src_in_reset_q |-> !src_ready && !src_req && !src_open)
  else $error("jlb_cdc_hs: source side not in its reset state");

  a_src_ready_only_in_run :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q) src_ready |-> src_run)
  else $error("jlb_cdc_hs: source ready outside a session");

  a_src_toggle_after_ack :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q) src_fire |-> src_req == src_ack)
  else $error("jlb_cdc_hs: new request before the last one was acknowledged");

  a_src_req_changes_on_fire :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q) $changed(
      src_req
  ) |-> $past(
      src_fire
  ) || $past(
      src_closing
  ))
  else $error("jlb_cdc_hs: request toggled without a transfer");

  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q) src_loaded_q && !$past(
      src_fire
  ) |-> $stable(
      src_hold_data
  ))
  else $error("jlb_cdc_hs: bundled data changed while held");

  // ==========================================================================
  // Destination side
  // ==========================================================================

  // High from a reset until the first edge after its release. Properties use
  // it instead of sampling the reset, which stays purely asynchronous.
  logic dst_in_reset_q;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_in_reset_q <= 1'b1;
    end else begin
      dst_in_reset_q <= 1'b0;
    end
  end

  a_dst_reset_values :
  assert property (@(posedge dst_clk) dst_in_reset_q |-> !dst_valid && !dst_ack)
  else $error("jlb_cdc_hs: destination side not in its reset state");

  a_dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q)
                   dst_valid && !dst_ready && dst_run_next |=> dst_valid && $stable(
      dst_data
  ))
  else $error("jlb_cdc_hs: destination valid dropped before it was taken");

  a_dst_capture_when_empty :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q) dst_capture |-> !dst_valid)
  else $error("jlb_cdc_hs: capture over an untaken transfer");

  a_dst_ack_after_take :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q) $changed(
      dst_ack
  ) |-> $past(
      dst_valid && dst_ready
  ) || $past(
      dst_going_idle
  ))
  else $error("jlb_cdc_hs: acknowledge toggled without a transfer");

  a_dst_ack_matches_req :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q)
                   dst_valid && dst_ready && dst_run_next |=> dst_ack == $past(
      dst_req
  ))
  else $error("jlb_cdc_hs: acknowledge does not follow the request");


  // ==========================================================================
  // Formal properties in simulation
  // ==========================================================================

  // The destination samples the held word at its next edge while
  // dst_capture is high, so the source must not take a new word then
  a_src_quiet_under_capture :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q) src_fire |-> !dst_capture)
  else $error("jlb_cdc_hs: held word replaced while the destination may capture it");

endmodule

bind jlb_cdc_hs jlb_cdc_hs_chk #(
    .Width(Width)
) u_cdc_hs_chk (
    .src_clk       (src_clk),
    .src_rst_n     (src_rst_n),
    .src_ready     (src_ready),
    .src_fire      (src_fire),
    .src_run       (src_state_q == SRC_RUN),
    .src_closing   (src_state_d == SRC_CLOSE),
    .src_req       (src_dst_req_q),
    .src_ack       (src_ack_delay_q[1]),
    .src_open      (src_dst_open_q),
    .src_hold_data (src_dst_data_q),
    .dst_clk       (dst_clk),
    .dst_rst_n     (dst_rst_n),
    .dst_valid     (dst_valid),
    .dst_ready     (dst_ready),
    .dst_data      (dst_data),
    .dst_capture   (dst_capture),
    .dst_run_next  (dst_state_d == DST_RUN),
    .dst_going_idle(dst_state_d == DST_IDLE),
    .dst_req       (dst_req_delay_q[1]),
    .dst_ack       (dst_src_ack_q)
);
