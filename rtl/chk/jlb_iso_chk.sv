// ============================================================================
// jlb_iso_chk.sv
// Assertions for the isolation controller
// ============================================================================

module jlb_iso_chk #(
    parameter int unsigned AckDelay   = 6,
    parameter int unsigned IsolateMax = 19,
    parameter int unsigned RestoreMax = 38
) (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic dom_pwr_on,
    input logic isolate_req,
    input logic restore_req,
    input logic isolated,
    input logic dom_iso_ack,
    input logic dom_rst_ack,
    input logic dom_iso_req,
    input logic dom_rst_req,
    input logic iso_ack_sync,
    input logic rst_ack_sync,
    input logic keep_en,
    input logic ctrl_run,
    input logic force_clk,
    input logic error,
    input logic in_function,
    input logic [3:0] state_q,
    input logic [3:0] state_d,
    input logic pwr_on_por_sync,
    input logic dom_rep_update,
    input logic dom_repair_done
);

  // ==========================================================================
  // Reset completion seen at the ports
  // ==========================================================================

  // High from a reset until the first edge after its release. Properties use
  // it instead of sampling the reset, which stays purely asynchronous.
  logic in_por_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      in_por_q <= 1'b1;
    end else begin
      in_por_q <= 1'b0;
    end
  end

  logic iso_req_prev_q;
  logic saw_rst_ack_q;
  logic reset_done_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_req_prev_q <= 1'b0;
    end else begin
      iso_req_prev_q <= dom_iso_req;
    end
  end

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      saw_rst_ack_q <= 1'b0;
      reset_done_q  <= 1'b0;
    end else if (dom_iso_req && !iso_req_prev_q) begin
      saw_rst_ack_q <= 1'b0;
      reset_done_q  <= 1'b0;
    end else begin
      if (dom_rst_req && rst_ack_sync) begin
        saw_rst_ack_q <= 1'b1;
      end
      if (saw_rst_ack_q && !dom_rst_req && !rst_ack_sync) begin
        reset_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_por_values :
  assert property (@(posedge clk) in_por_q |-> !dom_iso_req && !dom_rst_req && !error)
  else $error("jlb_iso: outputs not at their reset values");

  a_reset_only_isolated :
  assert property (@(posedge clk) disable iff (in_por_q) dom_rst_req |-> dom_iso_req)
  else $error("jlb_iso: reset requested without isolation");

  a_reset_after_iso_ack :
  assert property (@(posedge clk) disable iff (in_por_q) $rose(dom_rst_req) |-> $past(iso_ack_sync))
  else $error("jlb_iso: reset requested before isolation was acknowledged");

  a_reset_four_phase :
  assert property (@(posedge clk) disable iff (in_por_q) $rose(
      dom_rst_req
  ) |-> !$past(
      rst_ack_sync
  ))
  else $error("jlb_iso: reset requested while the last acknowledge is high");

  a_isolate_four_phase :
  assert property (@(posedge clk) disable iff (in_por_q) $rose(
      dom_iso_req
  ) |-> !$past(
      iso_ack_sync
  ))
  else $error("jlb_iso: isolation requested while the last acknowledge is high");

  a_release_after_reset :
  assert property (@(posedge clk) disable iff (in_por_q) $fell(
      dom_iso_req
  ) |-> $past(
      reset_done_q
  ) || $past(
      saw_rst_ack_q && !rst_ack_sync
  ))
  else $error("jlb_iso: isolation released before a completed reset");

  a_surviving_frozen :
  assert property (@(posedge clk) disable iff (in_por_q) !keep_en |=> $stable(dom_iso_req))
  else $error("jlb_iso: surviving state changed while frozen");

  a_freeze_first :
  assert property (@(posedge clk) disable iff (in_por_q) $fell(ctrl_run) |-> !$past(keep_en))
  else $error("jlb_iso: state machine reset before the surviving state was frozen");

  a_frozen_in_reset :
  assert property (@(posedge clk) disable iff (in_por_q) !ctrl_run |=> $stable(dom_iso_req))
  else $error("jlb_iso: surviving state changed while the controller is in reset");

  a_clock_forced_in_reset :
  assert property (@(posedge clk) disable iff (in_por_q) dom_rst_req |-> force_clk)
  else $error("jlb_iso: clock enable not forced during reset");

  a_function_released :
  assert property (@(posedge clk) disable iff (in_por_q) in_function |-> !dom_iso_req)
  else $error("jlb_iso: in function while isolated");

  // ==========================================================================
  // Repair-loaded flag
  // ==========================================================================

  a_repair_done_por :
  assert property (@(posedge clk) in_por_q |-> !dom_repair_done)
  else $error("jlb_iso: repair done set at power-on reset");

  a_repair_done_clear :
  assert property (@(posedge clk) disable iff (in_por_q || !por_n)
      !pwr_on_por_sync |=> !dom_repair_done)
  else $error("jlb_iso: repair done kept with the domain powered down");

  a_repair_done_set :
  assert property (@(posedge clk) disable iff (in_por_q || !por_n)
      pwr_on_por_sync && dom_rep_update |=> dom_repair_done)
  else $error("jlb_iso: repair done not set by the update strobe");

  a_repair_done_hold :
  assert property (@(posedge clk) disable iff (in_por_q || !por_n)
      pwr_on_por_sync && !dom_rep_update |=> $stable(
      dom_repair_done
  ))
  else $error("jlb_iso: repair done changed without update or power-down");

  c_repair_done_set :
  cover property (@(posedge clk) disable iff (in_por_q || !por_n)
      pwr_on_por_sync && dom_rep_update && !dom_repair_done);
  c_repair_done_clear :
  cover property (@(posedge clk) disable iff (in_por_q || !por_n)
      !pwr_on_por_sync && dom_repair_done);
  c_repair_done_set_and_clear :
  cover property (@(posedge clk) disable iff (in_por_q || !por_n)
      !pwr_on_por_sync && dom_rep_update);

  // ==========================================================================
  // Progress with a prompt domain
  // ==========================================================================

  // The bounds apply only while the domain has followed every request within
  // AckDelay cycles and the controller has run without reset since power-on.
  localparam int unsigned WaitW = 8;

  logic [WaitW-1:0] iso_ack_wait_q;
  logic [WaitW-1:0] rst_ack_wait_q;
  logic [WaitW-1:0] isolate_wait_q;
  logic [WaitW-1:0] restore_wait_q;
  logic             prompt_q;
  logic             prompt_lost;

  assign prompt_lost = !rst_n || !dom_pwr_on ||
      ((iso_ack_wait_q >= WaitW'(AckDelay)) && (dom_iso_ack != dom_iso_req)) ||
      ((rst_ack_wait_q >= WaitW'(AckDelay)) && (dom_rst_ack != dom_rst_req));

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_ack_wait_q <= '0;
      rst_ack_wait_q <= '0;
      isolate_wait_q <= '0;
      restore_wait_q <= '0;
      prompt_q       <= 1'b1;
    end else begin
      iso_ack_wait_q <= (dom_iso_ack == dom_iso_req) ? '0 : iso_ack_wait_q + 1'b1;
      rst_ack_wait_q <= (dom_rst_ack == dom_rst_req) ? '0 : rst_ack_wait_q + 1'b1;
      isolate_wait_q <= (isolate_req && !restore_req && !isolated) ? isolate_wait_q + 1'b1 : '0;
      restore_wait_q <= (restore_req && !in_function) ? restore_wait_q + 1'b1 : '0;
      if (prompt_lost) prompt_q <= 1'b0;
    end
  end

  a_isolate_bound :
  assert property (@(posedge clk) disable iff (in_por_q)
      prompt_q && !prompt_lost |-> isolate_wait_q <= WaitW'(IsolateMax))
  else $error("jlb_iso: isolation took longer than its bound");

  a_restore_bound :
  assert property (@(posedge clk) disable iff (in_por_q)
      prompt_q && !prompt_lost |-> restore_wait_q <= WaitW'(RestoreMax))
  else $error("jlb_iso: restore took longer than its bound");

  a_no_timeout :
  assert property (@(posedge clk) disable iff (in_por_q) prompt_q && !prompt_lost |-> !error)
  else $error("jlb_iso: handshake timed out with a prompt domain");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Controller states as encoded in jlb_iso
  localparam logic [3:0] StateBoot = 4'd0;
  localparam logic [3:0] StateIsoWait = 4'd2;
  localparam logic [3:0] StateIsoLate = 4'd3;
  localparam logic [3:0] StateRstStart = 4'd5;
  localparam logic [3:0] StateRstAssert = 4'd6;
  localparam logic [3:0] StateRstRelease = 4'd7;
  localparam logic [3:0] StateRelWait = 4'd8;
  localparam logic [3:0] StateRelLate = 4'd9;
  localparam logic [3:0] StateRstFail = 4'd10;

  // Each handshake timeout
  c_timeout_iso_ack :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateIsoWait) && (state_d == StateIsoLate));
  c_timeout_rst_ack_low :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateRstStart) && (state_d == StateRstFail));
  c_timeout_rst_ack_high :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateRstAssert) && (state_d == StateRstFail));
  c_timeout_rst_ack_fall :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateRstRelease) && (state_d == StateRstFail));
  c_timeout_release :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateRelWait) && (state_d == StateRelLate));

  // Recovery after a controller reset, and power loss while isolated
  c_boot_isolated :
  cover property (@(posedge clk) disable iff (in_por_q || !ctrl_run)
      (state_q == StateBoot) && (state_d == StateIsoWait));
  c_power_off_isolated :
  cover property (@(posedge clk) disable iff (in_por_q) !dom_pwr_on && dom_iso_req);

endmodule

bind jlb_iso jlb_iso_chk u_iso_chk (
    .clk            (clk),
    .por_n          (por_n),
    .rst_n          (rst_n),
    .dom_pwr_on     (dom_pwr_on),
    .isolate_req    (ep_iso_isolate_req),
    .restore_req    (ep_iso_restore_req),
    .isolated       (iso_ep_isolated),
    .dom_iso_ack    (dom_iso_ack),
    .dom_rst_ack    (dom_rst_ack),
    .dom_iso_req    (dom_iso_req),
    .dom_rst_req    (dom_rst_req),
    .iso_ack_sync   (iso_ack_sync),
    .rst_ack_sync   (rst_ack_sync),
    .keep_en        (keep_en_q),
    .ctrl_run       (ctrl_run_q),
    .force_clk      (iso_seq_force_clk),
    .error          (iso_ep_error),
    .in_function    (iso_ep_in_function),
    .state_q        (state_q),
    .state_d        (state_d),
    .pwr_on_por_sync(pwr_on_por_sync),
    .dom_rep_update (dom_rep_update),
    .dom_repair_done(dom_repair_done)
);
