// ============================================================================
// jlb_sched_drain.sv
// Fail FIFO drain of a session context
// ============================================================================

module jlb_sched_drain
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [DomIdxW-1:0] DomainId = '0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             admit_drain_start_p,
    input  logic            [  AxiAddrW-1:0] ctx_drain_table_addr,
    input  logic                             ctx_drain_stop,
    // requests
    input  logic                             ctx_drain_sent_p,
    input  pkt_kind_e                        ctx_drain_sent_kind,
    output logic                             drain_ctx_idle,
    output logic                             drain_ctx_chain_want,
    output logic            [           1:0] drain_ctx_chain_index,
    output logic                             drain_ctx_remove_want,
    output logic            [FailIndexW-1:0] drain_ctx_fail_index,
    output logic                             drain_ctx_removed_p,
    output logic                             drain_ctx_more,
    // completions
    input  logic                             host_drain_cpl_valid,
    input  chan_cpl_t                        host_drain_cpl,
    input  pkt_kind_e                        ctx_drain_cpl_kind,
    input  logic                             ctx_drain_cpl_bad,
    // chain table read and vector in the fetch queue
    output chain_control_t                   drain_queue_chain,
    input  chain_status_t                    queue_drain_chain,
    // fail log
    output logic                             drain_regs_fail_valid,
    output fail_log_entry_t                  drain_regs_fail,
    input  logic                             regs_drain_fail_ready
);

  localparam int unsigned ChainBeats = ChainEntryBytes / (AxiDataW / 8);
  localparam int unsigned ChainReads = ChainWords / MaxReadLen;
  localparam int unsigned OwedW = 4;
  localparam int unsigned ReadCountW = 3;
  localparam int unsigned PageW = AxiAddrW - 6;

  typedef enum logic [2:0] {
    FD_IDLE        = 3'd0,
    FD_READ        = 3'd1,
    FD_LOG         = 3'd2,
    FD_REMOVE      = 3'd3,
    FD_REMOVE_WAIT = 3'd4,
    FD_CHAIN       = 3'd5
  } fail_drain_e;

  // ==========================================================================
  // Completions
  // ==========================================================================

  logic cpl_fail_read;
  logic cpl_fail_remove;
  logic cpl_chain_read;
  logic head_valid;
  logic head_chain;
  logic drain_stop;

  assign cpl_fail_read   = host_drain_cpl_valid && (ctx_drain_cpl_kind == PKT_FAIL_READ);
  assign cpl_fail_remove = host_drain_cpl_valid && (ctx_drain_cpl_kind == PKT_FAIL_REMOVE);
  assign cpl_chain_read  = host_drain_cpl_valid && (ctx_drain_cpl_kind == PKT_CHAIN_READ);
  assign head_valid      = !ctx_drain_cpl_bad && host_drain_cpl.rdata[0][31];
  assign head_chain      = host_drain_cpl.rdata[0][28];

  // After ENDED a bad completion no longer ends the session, and a bad chain
  // READ then stops the drain here. The stop is registered to keep the wide
  // loads of the drain off the completion code, and the entry it stops can
  // complete no earlier than the cycle after.
  logic chain_bad_q;

  assign drain_stop = ctx_drain_stop || chain_bad_q;

  // ==========================================================================
  // Drain sequence
  // ==========================================================================

  fail_drain_e                  state_q;
  logic                         entry_chain_q;
  logic        [           3:0] count_read_q;
  logic                         chain_start;
  logic                         chain_done;

  // A fail head with a chain vector is drained in three overlapped parts: the
  // chain table entry of its window, four READs of the chain registers, and
  // the XOR of both in the mask buffer. Its entry is never pushed once the
  // drain has stopped.
  assign chain_start = cpl_fail_read && head_valid && head_chain && (state_q == FD_READ) &&
                       !drain_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= FD_IDLE;
      entry_chain_q <= 1'b0;
    end else if (admit_drain_start_p) begin
      state_q       <= FD_IDLE;
      entry_chain_q <= 1'b0;
    end else begin
      if (cpl_fail_read) entry_chain_q <= head_chain;

      unique case (state_q)
        FD_IDLE: begin
          if (ctx_drain_sent_p && (ctx_drain_sent_kind == PKT_FAIL_READ)) state_q <= FD_READ;
        end
        FD_READ: begin
          if (cpl_fail_read) begin
            if (!head_valid) state_q <= FD_IDLE;
            else if (!head_chain) state_q <= FD_LOG;
            else if (drain_stop) state_q <= FD_IDLE;
            else state_q <= FD_CHAIN;
          end
        end
        FD_CHAIN: begin
          if (drain_stop) state_q <= FD_IDLE;
          else if (chain_done) state_q <= FD_LOG;
        end
        FD_LOG: begin
          if (entry_chain_q && drain_stop) state_q <= FD_IDLE;
          else if (regs_drain_fail_ready) state_q <= FD_REMOVE;
        end
        FD_REMOVE: begin
          if (ctx_drain_sent_p && (ctx_drain_sent_kind == PKT_FAIL_REMOVE))
            state_q <= FD_REMOVE_WAIT;
        end
        FD_REMOVE_WAIT: begin
          if (cpl_fail_remove) state_q <= FD_IDLE;
        end
        default: state_q <= FD_IDLE;
      endcase
    end
  end

  assign drain_ctx_idle        = (state_q == FD_IDLE);
  assign drain_ctx_remove_want = (state_q == FD_REMOVE);
  assign drain_ctx_removed_p   = cpl_fail_remove && (state_q == FD_REMOVE_WAIT);
  assign drain_ctx_more        = !ctx_drain_cpl_bad && (count_read_q > 4'd1);
  assign drain_regs_fail_valid = (state_q == FD_LOG) && !(entry_chain_q && drain_stop);

  // Entry as read, its chain flag set once the vector is complete
  logic chain_table_error;

  always_ff @(posedge clk) begin
    if (cpl_fail_read && head_valid) begin
      drain_regs_fail.domain             <= DomainId;
      drain_regs_fail.kind               <= host_drain_cpl.rdata[0][29];
      drain_regs_fail.chain              <= 1'b0;
      drain_regs_fail.entry.window_index <= host_drain_cpl.rdata[0][15:0];
      drain_regs_fail.entry.last_pattern <= host_drain_cpl.rdata[1][15:0];
      drain_regs_fail.entry.signature    <= {host_drain_cpl.rdata[3], host_drain_cpl.rdata[2]};
      drain_ctx_fail_index               <= host_drain_cpl.rdata[0][23:16];
      count_read_q                       <= host_drain_cpl.rdata[1][19:16];
    end else if (chain_done) begin
      drain_regs_fail.chain <= !chain_table_error;
    end
  end

  // ==========================================================================
  // Chain table read and chain register READs
  // ==========================================================================

  // Beats are owed by every chain table read granted, also by one whose drain
  // has stopped. A new read is requested only when none is owed, so the beats
  // that follow its grant are all its own.
  logic                  active_q;
  logic                  request_q;
  logic                  granted_q;
  logic                  error_q;
  logic [     OwedW-1:0] owed_q;
  logic [ReadCountW-1:0] sent_q;
  logic [ReadCountW-1:0] received_q;
  logic                  rdata_take;

  assign rdata_take = cpl_chain_read && active_q && (received_q != ReadCountW'(ChainReads));

  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      request_q   <= 1'b0;
      granted_q   <= 1'b0;
      error_q     <= 1'b0;
      chain_bad_q <= 1'b0;
      clear_q     <= 1'b0;
      sent_q      <= '0;
      received_q  <= '0;
    end else if (admit_drain_start_p || chain_start) begin
      active_q    <= chain_start;
      request_q   <= chain_start;
      granted_q   <= 1'b0;
      error_q     <= 1'b0;
      chain_bad_q <= 1'b0;
      clear_q     <= chain_start;
      sent_q      <= '0;
      received_q  <= '0;
    end else if (drain_stop || chain_done) begin
      active_q    <= 1'b0;
      request_q   <= 1'b0;
      granted_q   <= 1'b0;
      chain_bad_q <= 1'b0;
      clear_q     <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (rdata_take && ctx_drain_cpl_bad) chain_bad_q <= 1'b1;
      if (queue_drain_chain.grant_p && request_q) begin
        request_q <= 1'b0;
        granted_q <= 1'b1;
      end
      if (queue_drain_chain.beat && granted_q && queue_drain_chain.error) error_q <= 1'b1;
      if (ctx_drain_sent_p && (ctx_drain_sent_kind == PKT_CHAIN_READ)) sent_q <= sent_q + 1'b1;
      if (rdata_take) received_q <= received_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (queue_drain_chain.grant_p ? OwedW'(ChainBeats) : '0) -
                OwedW'(queue_drain_chain.beat);
    end
  end

  // One 64-byte entry per window. The sum is formed from registers into the
  // registered request of the fetch queue.
  logic [PageW-1:0] entry_page;

  assign entry_page = ctx_drain_table_addr[AxiAddrW-1:6] +
                      PageW'(drain_regs_fail.entry.window_index);

  assign chain_done        = active_q && granted_q && (owed_q == '0) &&
                             (received_q == ReadCountW'(ChainReads));
  assign chain_table_error = error_q;

  assign drain_ctx_chain_want  = (state_q == FD_CHAIN) && (sent_q != ReadCountW'(ChainReads));
  assign drain_ctx_chain_index = sent_q[1:0];

  assign drain_queue_chain.want        = request_q && (owed_q == '0);
  assign drain_queue_chain.addr        = {entry_page, 6'b0};
  assign drain_queue_chain.clear       = clear_q;
  assign drain_queue_chain.open        = active_q && granted_q;
  assign drain_queue_chain.beat_index  = 3'(OwedW'(ChainBeats) - owed_q);
  assign drain_queue_chain.rdata_take  = rdata_take;
  assign drain_queue_chain.rdata_index = received_q[1:0];

  logic unused_inputs;
  assign unused_inputs = ^{ctx_drain_table_addr[5:0], host_drain_cpl.op,
                           host_drain_cpl.link_error, host_drain_cpl.code};

endmodule
