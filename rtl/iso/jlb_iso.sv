// ============================================================================
// jlb_iso.sv
// Domain isolation, reset and release handshakes
// ============================================================================

module jlb_iso
  import jlb_pkg::*;
(
    input  logic                clk,
    input  logic                por_n,
    input  logic                rst_n,
    input  logic                dom_pwr_on,
    input  logic                dom_pwr_on_async,
    input  logic [TimeoutW-1:0] ep_iso_timeout,
    input  logic                ep_iso_isolate_req,
    input  logic                ep_iso_restore_req,
    output logic                iso_ep_isolated,
    output logic                iso_ep_restored,
    output logic                iso_ep_error,
    output logic                iso_ep_in_function,
    output logic                iso_seq_force_clk,
    output logic                dom_iso_req,
    output logic                dom_rst_req,
    input  logic                dom_iso_ack,
    input  logic                dom_rst_ack,
    input  logic                dom_rep_update,
    output logic                dom_repair_done
);

  localparam int unsigned PrescaleW = 4;

  typedef enum logic [3:0] {
    ISO_BOOT        = 4'd0,
    ISO_FUNC        = 4'd1,
    ISO_ISO_WAIT    = 4'd2,
    ISO_ISO_LATE    = 4'd3,
    ISO_ISOLATED    = 4'd4,
    ISO_RST_START   = 4'd5,
    ISO_RST_ASSERT  = 4'd6,
    ISO_RST_RELEASE = 4'd7,
    ISO_REL_WAIT    = 4'd8,
    ISO_REL_LATE    = 4'd9,
    ISO_RST_FAIL    = 4'd10
  } iso_state_e;

  // ==========================================================================
  // Controller reset, synchronous in both edges
  // ==========================================================================

  // rst_n and power-down reach the handshake logic only through this
  // synchronizer. keep_en_q falls one cycle before ctrl_run_q clears the state
  // machine, so the surviving flops never capture a half-reset update.
  logic ctrl_run_async;
  logic ctrl_run_sync;
  logic keep_en_q;
  logic ctrl_run_q;

  assign ctrl_run_async = rst_n && dom_pwr_on;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_run_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in(ctrl_run_async),
      .sync_out(ctrl_run_sync)
  );

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      keep_en_q  <= 1'b0;
      ctrl_run_q <= 1'b0;
    end else begin
      keep_en_q  <= ctrl_run_sync;
      ctrl_run_q <= keep_en_q;
    end
  end

  // ==========================================================================
  // Acknowledge synchronizers
  // ==========================================================================

  logic iso_ack_sync;
  logic rst_ack_sync;

  jlb_sync2 #(
      .Width     (2),
      .ResetValue(2'b00)
  ) u_ack_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in({dom_iso_ack, dom_rst_ack}),
      .sync_out({iso_ack_sync, rst_ack_sync})
  );

  // ==========================================================================
  // Surviving isolation state
  // ==========================================================================

  logic iso_req_q;
  logic iso_req_set;
  logic iso_req_clear;

  // Updates need both stages of the run flag: keep_en_q freezes the state one
  // cycle before the state machine is cleared, and ctrl_run_q keeps it frozen
  // until the state machine has restarted from BOOT after a short reset pulse
  logic iso_req_en;

  assign iso_req_en = keep_en_q && ctrl_run_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_req_q <= 1'b0;
    end else if (iso_req_en && iso_req_set) begin
      iso_req_q <= 1'b1;
    end else if (iso_req_en && iso_req_clear) begin
      iso_req_q <= 1'b0;
    end
  end

  assign dom_iso_req = iso_req_q;

  // ==========================================================================
  // Timeout, in units of 16 cycles
  // ==========================================================================

  iso_state_e                 state_q;
  iso_state_e                 state_d;
  logic       [PrescaleW-1:0] prescale_q;
  logic       [ TimeoutW-1:0] ticks_q;
  logic                       timer_restart;
  logic                       tick;
  logic                       expired;

  assign timer_restart = !ctrl_run_q || (state_d != state_q);
  assign tick = (prescale_q == '1);
  // A programmed value of zero disables the timeout.
  assign expired = (ep_iso_timeout != '0) && (ticks_q == ep_iso_timeout);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      prescale_q <= '0;
    end else if (timer_restart) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      ticks_q <= '0;
    end else if (timer_restart) begin
      ticks_q <= '0;
    end else if (tick && (ticks_q != '1)) begin
      ticks_q <= ticks_q + 1'b1;
    end
  end

  // ==========================================================================
  // Handshake state machine
  // ==========================================================================

  logic restore_pending_q;
  logic rst_req_q;
  logic error_q;
  logic timed_out;

  always_comb begin
    state_d   = state_q;
    timed_out = 1'b0;
    unique case (state_q)
      ISO_BOOT: begin
        if (iso_req_q) begin
          state_d = ISO_ISO_WAIT;
        end else if (iso_ack_sync) begin
          state_d = ISO_REL_WAIT;
        end else begin
          state_d = ISO_FUNC;
        end
      end
      ISO_FUNC: begin
        if (ep_iso_isolate_req && !ep_iso_restore_req && !iso_ack_sync) begin
          state_d = ISO_ISO_WAIT;
        end
      end
      ISO_ISO_WAIT: begin
        if (iso_ack_sync) begin
          state_d = ISO_ISOLATED;
        end else if (expired) begin
          state_d   = ISO_ISO_LATE;
          timed_out = 1'b1;
        end
      end
      // Timed out: keep iso_req high and wait, because a domain that has not
      // acknowledged isolation must not be reset.
      ISO_ISO_LATE: begin
        if (iso_ack_sync) begin
          state_d = ISO_ISOLATED;
        end
      end
      ISO_ISOLATED: begin
        if (restore_pending_q || ep_iso_restore_req) begin
          state_d = ISO_RST_START;
        end
      end
      // rst_req rises only after the last acknowledge has fallen, and only
      // while isolation is still acknowledged: a domain that drops iso_ack as
      // it powers down must not see a reset request
      ISO_RST_START: begin
        if (!rst_ack_sync && iso_ack_sync) begin
          state_d = ISO_RST_ASSERT;
        end else if (expired) begin
          state_d   = ISO_RST_FAIL;
          timed_out = 1'b1;
        end
      end
      ISO_RST_ASSERT: begin
        if (rst_ack_sync) begin
          state_d = ISO_RST_RELEASE;
        end else if (expired) begin
          state_d   = ISO_RST_FAIL;
          timed_out = 1'b1;
        end
      end
      ISO_RST_RELEASE: begin
        if (!rst_ack_sync) begin
          state_d = ISO_REL_WAIT;
        end else if (expired) begin
          state_d   = ISO_RST_FAIL;
          timed_out = 1'b1;
        end
      end
      ISO_REL_WAIT: begin
        if (!iso_ack_sync) begin
          state_d = ISO_FUNC;
        end else if (expired) begin
          state_d   = ISO_REL_LATE;
          timed_out = 1'b1;
        end
      end
      ISO_REL_LATE: begin
        if (!iso_ack_sync) begin
          state_d = ISO_FUNC;
        end
      end
      // Left only through a controller reset, which runs the reset again
      ISO_RST_FAIL: begin
        state_d = ISO_RST_FAIL;
      end
      default: state_d = ISO_BOOT;
    endcase
  end

  assign iso_req_set   = (state_q == ISO_FUNC) && (state_d == ISO_ISO_WAIT);
  assign iso_req_clear = (state_q == ISO_RST_RELEASE) && (state_d == ISO_REL_WAIT);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      state_q <= ISO_BOOT;
    end else if (!ctrl_run_q) begin
      state_q <= ISO_BOOT;
    end else begin
      state_q <= state_d;
    end
  end

  // A restore request is kept, so a late isolation acknowledge still leads to
  // reset and release after the endpoint has given up waiting.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      restore_pending_q <= 1'b0;
    end else if (!ctrl_run_q) begin
      restore_pending_q <= 1'b0;
    end else if ((state_q == ISO_BOOT) && iso_req_q) begin
      restore_pending_q <= 1'b1;
    end else if (state_d == ISO_FUNC) begin
      restore_pending_q <= 1'b0;
    end else if (ep_iso_restore_req && (state_q != ISO_FUNC)) begin
      restore_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      rst_req_q <= 1'b0;
    end else if (!ctrl_run_q) begin
      rst_req_q <= 1'b0;
    end else begin
      rst_req_q <= (state_d == ISO_RST_ASSERT);
    end
  end

  assign dom_rst_req = rst_req_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      error_q <= 1'b0;
    end else if (!ctrl_run_q) begin
      error_q <= 1'b0;
    end else if (timed_out) begin
      error_q <= 1'b1;
    end else if ((state_q == ISO_FUNC) && !ep_iso_isolate_req && !ep_iso_restore_req) begin
      error_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Registered status
  // ==========================================================================

  logic isolated_q;
  logic restored_q;
  logic in_function_q;
  logic force_clk_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      isolated_q    <= 1'b0;
      restored_q    <= 1'b0;
      in_function_q <= 1'b0;
      force_clk_q   <= 1'b0;
    end else if (!ctrl_run_q) begin
      isolated_q    <= 1'b0;
      restored_q    <= 1'b0;
      in_function_q <= 1'b0;
      force_clk_q   <= 1'b0;
    end else begin
      isolated_q <= (state_d == ISO_ISOLATED) || (state_d == ISO_ISO_LATE) ||
          (state_d == ISO_RST_START) || (state_d == ISO_RST_ASSERT) ||
          (state_d == ISO_RST_RELEASE) || (state_d == ISO_RST_FAIL);
      restored_q <= (state_d == ISO_FUNC) || (state_d == ISO_REL_LATE) || (state_d == ISO_RST_FAIL);
      in_function_q <= (state_d == ISO_FUNC);
      force_clk_q <= (state_d == ISO_RST_START) || (state_d == ISO_RST_ASSERT) ||
          (state_d == ISO_RST_RELEASE) || (state_d == ISO_REL_WAIT) ||
          (state_d == ISO_REL_LATE);
    end
  end

  assign iso_ep_isolated    = isolated_q;
  assign iso_ep_restored    = restored_q;
  assign iso_ep_error       = error_q;
  assign iso_ep_in_function = in_function_q;
  assign iso_seq_force_clk  = force_clk_q;

  // ==========================================================================
  // Repair-loaded flag
  // ==========================================================================

  // Power is synchronized here on por_n alone, so a controller reset neither
  // clears the flag nor hides a power-down that happens during it
  logic pwr_on_por_sync;
  logic repair_done_q;
  logic repair_done_set;
  logic repair_done_clear;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_repair_pwr_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in(dom_pwr_on_async),
      .sync_out(pwr_on_por_sync)
  );

  assign repair_done_clear = !pwr_on_por_sync;
  assign repair_done_set   = dom_rep_update;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      repair_done_q <= 1'b0;
    end else if (repair_done_clear) begin
      repair_done_q <= 1'b0;
    end else if (repair_done_set) begin
      repair_done_q <= 1'b1;
    end
  end

  assign dom_repair_done = repair_done_q;

endmodule
