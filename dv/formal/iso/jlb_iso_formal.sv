// ============================================================================
// jlb_iso_formal.sv
// Formal harness for the isolation controller
// ============================================================================

module jlb_iso_formal
  import jlb_pkg::*;
#(
    parameter bit          Responsive   = 1'b0,
    parameter bit          PowerAckDrop = 1'b1,
    parameter int unsigned AckDelay     = 6,
    parameter int unsigned IsolateMax   = 19,
    parameter int unsigned RestoreMax   = 38
) (
    input logic                clk,
    input logic                por_n,
    input logic                rst_n,
    input logic                dom_pwr_on,
    input logic [TimeoutW-1:0] ep_iso_timeout,
    input logic                ep_iso_isolate_req,
    input logic                ep_iso_restore_req,
    input logic                dom_iso_ack,
    input logic                dom_rst_ack,
    input logic                dom_pwr_on_async,
    input logic                dom_rep_update
);

  localparam int unsigned WaitW = 8;

  logic iso_ep_isolated;
  logic iso_ep_restored;
  logic iso_ep_error;
  logic iso_ep_in_function;
  logic iso_seq_force_clk;
  logic dom_iso_req;
  logic dom_rst_req;
  logic dom_repair_done;

  jlb_iso u_iso (
      .clk               (clk),
      .por_n             (por_n),
      .rst_n             (rst_n),
      .dom_pwr_on        (dom_pwr_on),
      .ep_iso_timeout    (ep_iso_timeout),
      .ep_iso_isolate_req(ep_iso_isolate_req),
      .ep_iso_restore_req(ep_iso_restore_req),
      .iso_ep_isolated   (iso_ep_isolated),
      .iso_ep_restored   (iso_ep_restored),
      .iso_ep_error      (iso_ep_error),
      .iso_ep_in_function(iso_ep_in_function),
      .iso_seq_force_clk (iso_seq_force_clk),
      .dom_iso_req       (dom_iso_req),
      .dom_rst_req       (dom_rst_req),
      .dom_iso_ack       (dom_iso_ack),
      .dom_rst_ack       (dom_rst_ack),
      .dom_pwr_on_async  (dom_pwr_on_async),
      .dom_rep_update    (dom_rep_update),
      .dom_repair_done   (dom_repair_done)
  );

  // ==========================================================================
  // Power-on reset in the first cycle only
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    assume (por_n == started_q);
  end

  // ==========================================================================
  // Acknowledges as the controller sees them
  // ==========================================================================

  logic [1:0] iso_ack_meta_q;
  logic [1:0] rst_ack_meta_q;
  logic       iso_ack_sync;
  logic       rst_ack_sync;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_ack_meta_q <= '0;
      rst_ack_meta_q <= '0;
    end else begin
      iso_ack_meta_q <= {iso_ack_meta_q[0], dom_iso_ack};
      rst_ack_meta_q <= {rst_ack_meta_q[0], dom_rst_ack};
    end
  end

  assign iso_ack_sync = iso_ack_meta_q[1];
  assign rst_ack_sync = rst_ack_meta_q[1];

  // ==========================================================================
  // History for the edge properties
  // ==========================================================================

  logic iso_req_prev_q;
  logic rst_req_prev_q;
  logic iso_ack_sync_prev_q;
  logic rst_ack_sync_prev_q;
  logic saw_rst_ack_q;
  logic reset_done_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_req_prev_q      <= 1'b0;
      rst_req_prev_q      <= 1'b0;
      iso_ack_sync_prev_q <= 1'b0;
      rst_ack_sync_prev_q <= 1'b0;
    end else begin
      iso_req_prev_q      <= dom_iso_req;
      rst_req_prev_q      <= dom_rst_req;
      iso_ack_sync_prev_q <= iso_ack_sync;
      rst_ack_sync_prev_q <= rst_ack_sync;
    end
  end

  // ==========================================================================
  // Four-phase domain
  // ==========================================================================

  // An acknowledge changes only towards its request, after any delay, or falls
  // while the domain is powered down (PowerAckDrop). The controller does not
  // watch dom_iso_ack during the reset, so a domain that drops it early can
  // see dom_rst_req without isolation acknowledged.
  logic dom_iso_ack_q;
  logic dom_rst_ack_q;

  always_ff @(posedge clk) begin
    dom_iso_ack_q <= dom_iso_ack;
    dom_rst_ack_q <= dom_rst_ack;
  end

  always_comb begin
    if (started_q && (dom_iso_ack != dom_iso_ack_q)) begin
      assume ((dom_iso_ack == iso_req_prev_q) || (PowerAckDrop && !dom_iso_ack && !dom_pwr_on));
    end
    if (started_q && (dom_rst_ack != dom_rst_ack_q)) begin
      assume ((dom_rst_ack == rst_req_prev_q) || (PowerAckDrop && !dom_rst_ack && !dom_pwr_on));
    end
  end

  // A reset handshake is complete once rst_ack was seen high under rst_req
  // and both were then seen low. Tracking restarts with every isolation.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      saw_rst_ack_q <= 1'b0;
      reset_done_q  <= 1'b0;
    end else if (dom_iso_req && !iso_req_prev_q) begin
      saw_rst_ack_q <= 1'b0;
      reset_done_q  <= 1'b0;
    end else begin
      if (dom_rst_req && rst_ack_sync) saw_rst_ack_q <= 1'b1;
      if (saw_rst_ack_q && !dom_rst_req && !rst_ack_sync) reset_done_q <= 1'b1;
    end
  end

  logic rst_req_rose;
  logic iso_req_rose;
  logic iso_req_fell;

  assign rst_req_rose = dom_rst_req && !rst_req_prev_q;
  assign iso_req_rose = dom_iso_req && !iso_req_prev_q;
  assign iso_req_fell = !dom_iso_req && iso_req_prev_q;

  // ==========================================================================
  // Safety properties, any delay, any reset and power sequence
  // ==========================================================================

  always_comb begin
    if (started_q) begin
      a_reset_only_isolated : assert (!dom_rst_req || dom_iso_req);
      a_reset_after_iso_ack : assert (!rst_req_rose || iso_ack_sync_prev_q);
      a_reset_four_phase : assert (!rst_req_rose || !rst_ack_sync_prev_q);
      a_isolate_four_phase : assert (!iso_req_rose || !iso_ack_sync_prev_q);
      a_release_after_reset :
      assert (!iso_req_fell || reset_done_q || (saw_rst_ack_q && !rst_ack_sync_prev_q));
      a_clock_forced_in_reset : assert (!dom_rst_req || iso_seq_force_clk);
      a_function_released : assert (!iso_ep_in_function || !dom_iso_req);
    end
  end

  // ==========================================================================
  // Repair-loaded flag, any power and update sequence
  // ==========================================================================

  logic [1:0] pwr_meta_q;
  logic       repair_done_prev_q;
  logic       update_prev_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      pwr_meta_q         <= '0;
      repair_done_prev_q <= 1'b0;
      update_prev_q      <= 1'b0;
    end else begin
      pwr_meta_q         <= {pwr_meta_q[0], dom_pwr_on_async};
      repair_done_prev_q <= dom_repair_done;
      update_prev_q      <= dom_rep_update;
    end
  end

  logic pwr_prev_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      pwr_prev_q <= 1'b0;
    end else begin
      pwr_prev_q <= pwr_meta_q[1];
    end
  end

  always_comb begin
    if (started_q) begin
      a_repair_done_clear : assert (pwr_prev_q || !dom_repair_done);
      a_repair_done_set : assert (!pwr_prev_q || !update_prev_q || dom_repair_done);
      a_repair_done_hold :
      assert (!pwr_prev_q || update_prev_q || (dom_repair_done == repair_done_prev_q));
    end
  end

  // ==========================================================================
  // Progress with a domain that answers within AckDelay cycles
  // ==========================================================================

  if (Responsive) begin : gen_progress
    logic [WaitW-1:0] iso_ack_wait_q;
    logic [WaitW-1:0] rst_ack_wait_q;
    logic [WaitW-1:0] isolate_wait_q;
    logic [WaitW-1:0] restore_wait_q;
    logic             settled_q;

    // The domain answers every request within AckDelay cycles
    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        iso_ack_wait_q <= '0;
        rst_ack_wait_q <= '0;
      end else begin
        iso_ack_wait_q <= (dom_iso_ack == dom_iso_req) ? '0 : iso_ack_wait_q + 1'b1;
        rst_ack_wait_q <= (dom_rst_ack == dom_rst_req) ? '0 : rst_ack_wait_q + 1'b1;
      end
    end

    always_comb begin
      if (dom_pwr_on && (iso_ack_wait_q >= WaitW'(AckDelay))) assume (dom_iso_ack == dom_iso_req);
      if (dom_pwr_on && (rst_ack_wait_q >= WaitW'(AckDelay))) assume (dom_rst_ack == dom_rst_req);
    end

    // Controller reset and power may toggle until both are first seen high,
    // and stay high from then on. The bounds are counted from that cycle.
    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        settled_q <= 1'b0;
      end else if (rst_n && dom_pwr_on) begin
        settled_q <= 1'b1;
      end
    end

    always_comb begin
      if (settled_q) assume (rst_n && dom_pwr_on);
    end

    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        isolate_wait_q <= '0;
        restore_wait_q <= '0;
      end else if (!settled_q) begin
        isolate_wait_q <= '0;
        restore_wait_q <= '0;
      end else begin
        isolate_wait_q <= (ep_iso_isolate_req && !ep_iso_restore_req && !iso_ep_isolated) ?
            isolate_wait_q + 1'b1 : '0;
        restore_wait_q <= (ep_iso_restore_req && !iso_ep_in_function) ? restore_wait_q + 1'b1 : '0;
      end
    end

    always_comb begin
      if (settled_q) begin
        a_isolate_bound : assert (isolate_wait_q <= WaitW'(IsolateMax));
        a_restore_bound : assert (restore_wait_q <= WaitW'(RestoreMax));
        a_no_timeout : assert (!iso_ep_error);
      end
    end
  end

endmodule
