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
    input logic             src_peer_up,
    input logic             src_busy,
    input logic             src_drop_p,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic [Width-1:0] dst_data,
    input logic             dst_capture,
    input logic             dst_run_next,
    input logic             dst_going_idle,
    input logic             dst_req,
    input logic             dst_ack,
    input logic             dst_wait,
    input logic             dst_settled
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

  // Properties that look one edge back stay off for one more edge, because
  // a reset pulse with no clock edge inside leaves their past values from
  // before it
  logic src_after_reset_q;
  logic src_reset_near;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_after_reset_q <= 1'b1;
    end else begin
      src_after_reset_q <= src_in_reset_q;
    end
  end

  assign src_reset_near = src_in_reset_q || src_after_reset_q;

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
  assert property (@(posedge src_clk) disable iff (src_reset_near) $changed(
      src_req
  ) |-> $past(
      src_fire
  ) || $past(
      src_closing
  ))
  else $error("jlb_cdc_hs: request toggled without a transfer");

  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (src_reset_near) src_loaded_q && !$past(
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

  // Properties that look one edge back stay off for one more edge, because
  // a reset pulse with no clock edge inside leaves their past values from
  // before it
  logic dst_after_reset_q;
  logic dst_reset_near;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_after_reset_q <= 1'b1;
    end else begin
      dst_after_reset_q <= dst_in_reset_q;
    end
  end

  assign dst_reset_near = dst_in_reset_q || dst_after_reset_q;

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
  assert property (@(posedge dst_clk) disable iff (dst_reset_near) $changed(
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


  // After its own reset the destination stays closed until its settle marks
  // are counted and it has seen the source close. Until then it captures
  // nothing, so a request from before the reset is never taken as new.
  logic dst_fresh_q;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_fresh_q <= 1'b1;
    end else if (dst_wait && dst_going_idle) begin
      dst_fresh_q <= 1'b0;
    end
  end

  a_dst_wait_until_settled :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q)
                   dst_wait && !dst_settled |=> dst_wait)
  else $error("jlb_cdc_hs: destination left its reset wait before settling");

  a_dst_fresh_closed :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q)
                   dst_fresh_q |-> !dst_valid && !dst_capture && !dst_ack)
  else $error("jlb_cdc_hs: destination opened before the source closed after its reset");

  // ==========================================================================
  // Both sides
  // ==========================================================================

  // A word in flight when the source sees a destination reset is reported
  a_src_drop_at_peer_reset :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q)
                   src_run && src_busy && !src_peer_up |=> src_drop_p)
  else $error("jlb_cdc_hs: word lost to a destination reset without a drop report");

  // Every word taken at the destination was offered after the previous take.
  // The fire count is read across the clocks, which is safe in simulation
  // only. Two-state types start at zero, so no reset is needed.
  int unsigned src_fires;
  int unsigned fires_at_take;
  bit          taken_once_q;

  always_ff @(posedge src_clk) begin
    if (src_fire) src_fires <= src_fires + 1;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_valid && dst_ready) begin
      taken_once_q  <= 1'b1;
      fires_at_take <= src_fires;
    end
  end

  a_take_once :
  assert property (@(posedge dst_clk) disable iff (dst_in_reset_q)
                   dst_valid && dst_ready && taken_once_q |-> src_fires != fires_at_take)
  else $error("jlb_cdc_hs: word handed over twice");

  // With both sides out of reset and both clocks running, the source opens
  // within StuckEdges edges of each clock
  localparam int unsigned StuckEdges = 96;

  logic        both_up;
  int unsigned src_closed_edges;
  int unsigned dst_closed_edges;

  assign both_up = src_rst_n && dst_rst_n;

  always_ff @(posedge src_clk or negedge both_up) begin
    if (!both_up || src_run) src_closed_edges <= 0;
    else if (src_closed_edges < StuckEdges) src_closed_edges <= src_closed_edges + 1;
  end

  always_ff @(posedge dst_clk or negedge both_up) begin
    if (!both_up || src_run) dst_closed_edges <= 0;
    else if (dst_closed_edges < StuckEdges) dst_closed_edges <= dst_closed_edges + 1;
  end

  a_no_wedge :
  assert property (@(posedge src_clk) disable iff (src_in_reset_q)
                   !(src_closed_edges == StuckEdges && dst_closed_edges == StuckEdges))
  else $error("jlb_cdc_hs: source still closed with both sides up and both clocks running");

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
    .src_peer_up   (src_peer_up),
    .src_busy      (src_busy),
    .src_drop_p    (src_drop_p),
    .dst_clk       (dst_clk),
    .dst_rst_n     (dst_rst_n),
    .dst_valid     (dst_valid),
    .dst_ready     (dst_ready),
    .dst_data      (dst_data),
    .dst_capture   (dst_capture),
    .dst_run_next  (dst_state_d == DST_RUN),
    .dst_going_idle(dst_state_d == DST_IDLE),
    .dst_req       (dst_req_delay_q[1]),
    .dst_ack       (dst_src_ack_q),
    .dst_wait      (dst_state_q == DST_WAIT),
    .dst_settled   (dst_settled)
);
