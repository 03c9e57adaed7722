// ============================================================================
// jlb_cdc_hs.sv
// Bundled-data clock crossing with toggle handshake
// ============================================================================

module jlb_cdc_hs #(
    parameter int unsigned Width = 32
) (
    // source side
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [Width-1:0] src_data,
    output logic             src_drop_p,
    // destination side
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    input  logic             dst_ready,
    output logic [Width-1:0] dst_data
);

  localparam int unsigned SettleBeats = 4;
  localparam int unsigned SettleW = $clog2(SettleBeats + 1);

  typedef enum logic [1:0] {
    SRC_CLOSE = 2'd0,
    SRC_OPEN  = 2'd1,
    SRC_RUN   = 2'd2
  } src_state_e;

  typedef enum logic [1:0] {
    DST_WAIT = 2'd0,
    DST_IDLE = 2'd1,
    DST_RUN  = 2'd2
  } dst_state_e;

  // Cross-domain flops
  logic                   src_dst_open_q;
  logic                   src_dst_req_q;
  logic                   src_dst_beat_q;
  logic       [Width-1:0] src_dst_data_q;
  logic                   src_dst_mark_q;
  logic                   dst_src_open_q;
  logic                   dst_src_ack_q;
  logic                   dst_src_beat_q;
  logic                   dst_src_mark_q;

  // ==========================================================================
  // Source side
  // ==========================================================================

  logic                   dst_rst_stretch_n;
  logic                   src_peer_up;
  logic                   src_open_sync;
  logic                   src_ack_sync;
  logic       [      1:0] src_ack_delay_q;
  src_state_e             src_state_q;
  src_state_e             src_state_d;
  logic                   src_busy;
  logic                   src_fire;
  logic                   src_drop_q;

  // Far reset seen in both edges on src_clk. The stretch stage keeps a short
  // destination reset pulse from being missed.
  jlb_rst_sync u_src_peer_rst (
      .clk        (src_clk),
      .rst_async_n(dst_rst_n),
      .rst_sync_n (dst_rst_stretch_n)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_src_peer_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(dst_rst_stretch_n),
      .sync_out(src_peer_up)
  );

  // Reset value 1 so the source never opens on a stale low level
  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_src_open_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(dst_src_open_q),
      .sync_out(src_open_sync)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_src_ack_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(dst_src_ack_q),
      .sync_out(src_ack_sync)
  );

  logic               src_beat_sync;
  logic [SettleW-1:0] src_settle_q;
  logic               src_settled;

  // After its own reset the source stays closed for SettleBeats round trips
  // of a beat that the destination toggles once it sees its last value
  // returned. Each trip takes at least two destination edges, so by then the
  // destination has seen the reset, left the old session and flushed every
  // request and open level from before it, and it can no longer capture the
  // held word on a stale view while a new transfer rewrites it. A stopped
  // destination clock keeps the source closed.
  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_src_beat_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(dst_src_beat_q),
      .sync_out(src_beat_sync)
  );

  assign src_settled = (src_settle_q == SettleW'(SettleBeats));

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_dst_beat_q <= 1'b0;
      src_settle_q   <= '0;
    end else if (!src_settled && (src_beat_sync != src_dst_beat_q)) begin
      src_dst_beat_q <= src_beat_sync;
      src_settle_q   <= src_settle_q + 1'b1;
    end
  end

  // Mark that the destination counts after its own reset, toggled each time
  // the destination has returned the last one
  logic src_mark_sync;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_src_mark_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .async_in(dst_src_mark_q),
      .sync_out(src_mark_sync)
  );

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_dst_mark_q <= 1'b0;
    end else if (src_mark_sync == src_dst_mark_q) begin
      src_dst_mark_q <= !src_dst_mark_q;
    end
  end

  // Two extra stages on the acknowledge so a far reset is always seen before
  // the acknowledge edge that the reset itself causes.
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_ack_delay_q <= '0;
    end else begin
      src_ack_delay_q <= {src_ack_delay_q[0], src_ack_sync};
    end
  end

  // Session state
  always_comb begin
    src_state_d = src_state_q;
    unique case (src_state_q)
      SRC_CLOSE: begin
        if (src_peer_up && !src_open_sync && src_settled) begin
          src_state_d = SRC_OPEN;
        end
      end
      SRC_OPEN: begin
        if (!src_peer_up) begin
          src_state_d = SRC_CLOSE;
        end else if (src_open_sync && !src_ack_delay_q[1]) begin
          src_state_d = SRC_RUN;
        end
      end
      SRC_RUN: begin
        if (!src_peer_up) begin
          src_state_d = SRC_CLOSE;
        end
      end
      default: src_state_d = SRC_CLOSE;
    endcase
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_state_q <= SRC_CLOSE;
    end else begin
      src_state_q <= src_state_d;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_dst_open_q <= 1'b0;
    end else begin
      src_dst_open_q <= (src_state_d != SRC_CLOSE);
    end
  end

  // Transfer
  assign src_busy  = (src_dst_req_q != src_ack_delay_q[1]);
  assign src_ready = (src_state_q == SRC_RUN) && src_peer_up && !src_busy;
  assign src_fire  = src_valid && src_ready;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_dst_req_q <= 1'b0;
    end else if (src_state_d == SRC_CLOSE) begin
      src_dst_req_q <= 1'b0;
    end else if (src_fire) begin
      src_dst_req_q <= !src_dst_req_q;
    end
  end

  // The data register is not reset, so a source reset never disturbs a
  // capture already under way on the far side.
  always_ff @(posedge src_clk) begin
    if (src_fire) begin
      src_dst_data_q <= src_data;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_drop_q <= 1'b0;
    end else begin
      src_drop_q <= (src_state_q == SRC_RUN) && !src_peer_up && src_busy;
    end
  end

  assign src_drop_p = src_drop_q;

  // ==========================================================================
  // Destination side
  // ==========================================================================

  logic                   src_rst_stretch_n;
  logic                   dst_peer_up;
  logic                   dst_open_sync;
  logic                   dst_req_sync;
  logic       [      1:0] dst_req_delay_q;
  dst_state_e             dst_state_q;
  dst_state_e             dst_state_d;
  logic                   dst_pending;
  logic                   dst_capture;
  logic                   dst_fire;
  logic                   dst_valid_q;
  logic       [Width-1:0] dst_data_q;

  jlb_rst_sync u_dst_peer_rst (
      .clk        (dst_clk),
      .rst_async_n(src_rst_n),
      .rst_sync_n (src_rst_stretch_n)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_dst_peer_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(src_rst_stretch_n),
      .sync_out(dst_peer_up)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_dst_open_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(src_dst_open_q),
      .sync_out(dst_open_sync)
  );

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_dst_req_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(src_dst_req_q),
      .sync_out(dst_req_sync)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_req_delay_q <= '0;
    end else begin
      dst_req_delay_q <= {dst_req_delay_q[0], dst_req_sync};
    end
  end

  // After its own reset the destination stays in DST_WAIT for SettleBeats
  // round trips of a mark that the source toggles once it sees its last value
  // returned, as the source does with its beat. The far side has then seen
  // the reset and closed, and every synchronized copy of the source's state
  // holds a value sent after the release instead of its reset value. A
  // stopped source clock keeps the destination closed.
  logic               dst_mark_sync;
  logic [SettleW-1:0] dst_settle_q;
  logic               dst_settled;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_dst_mark_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(src_dst_mark_q),
      .sync_out(dst_mark_sync)
  );

  assign dst_settled = (dst_settle_q == SettleW'(SettleBeats));

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_src_mark_q <= 1'b0;
      dst_settle_q   <= '0;
    end else if (!dst_settled && (dst_mark_sync != dst_src_mark_q)) begin
      dst_src_mark_q <= dst_mark_sync;
      dst_settle_q   <= dst_settle_q + 1'b1;
    end
  end

  // Session state
  always_comb begin
    dst_state_d = dst_state_q;
    unique case (dst_state_q)
      DST_WAIT: begin
        if (dst_settled && !dst_open_sync) begin
          dst_state_d = DST_IDLE;
        end
      end
      DST_IDLE: begin
        if (dst_peer_up && dst_open_sync && !dst_req_delay_q[1]) begin
          dst_state_d = DST_RUN;
        end
      end
      DST_RUN: begin
        if (!dst_peer_up || !dst_open_sync) begin
          dst_state_d = DST_IDLE;
        end
      end
      default: dst_state_d = DST_WAIT;
    endcase
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_state_q <= DST_WAIT;
    end else begin
      dst_state_q <= dst_state_d;
    end
  end

  // Beat that the source counts after its reset
  logic dst_beat_sync;

  jlb_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_dst_beat_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .async_in(src_dst_beat_q),
      .sync_out(dst_beat_sync)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_src_beat_q <= 1'b0;
    end else if (dst_beat_sync == dst_src_beat_q) begin
      dst_src_beat_q <= !dst_src_beat_q;
    end
  end

  // Reset value 1 asks the source to close before a new session opens
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_src_open_q <= 1'b1;
    end else begin
      dst_src_open_q <= (dst_state_d != DST_IDLE);
    end
  end

  // Capture and acknowledge
  assign dst_pending = (dst_req_delay_q[1] != dst_src_ack_q);
  assign dst_capture = (dst_state_q == DST_RUN) && dst_peer_up && dst_open_sync &&
      dst_pending && !dst_valid_q;
  assign dst_fire = dst_valid_q && dst_ready;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else if (dst_state_d != DST_RUN) begin
      dst_valid_q <= 1'b0;
    end else if (dst_capture) begin
      dst_valid_q <= 1'b1;
    end else if (dst_fire) begin
      dst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_dst_data_q;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_src_ack_q <= 1'b0;
    end else if (dst_state_d == DST_IDLE) begin
      dst_src_ack_q <= 1'b0;
    end else if (dst_fire && (dst_state_d == DST_RUN)) begin
      dst_src_ack_q <= !dst_src_ack_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
