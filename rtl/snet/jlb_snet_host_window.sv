// ============================================================================
// jlb_snet_host_window.sv
// Per-destination go-back-N window and replay buffer
// ============================================================================

module jlb_snet_host_window
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
#(
    parameter bit Group = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [    AttemptW-1:0] cfg_attempt_limit,
    input  logic        [    TimeoutW-1:0] cfg_response_timeout,
    input  logic                           dom_pwr_on,
    // state seen by the builder
    output logic                           win_tx_room,
    output logic        [ReplayCountW-1:0] win_tx_free_words,
    output logic                           win_tx_barrier,
    output logic                           win_tx_sync_need,
    output logic                           win_tx_discard,
    output logic                           win_tx_empty,
    output logic                           win_tx_resend_ready,
    output logic        [        SeqW-1:0] win_tx_tail_seq,
    output win_resend_t                    win_tx_resend,
    output logic        [  NumDomains-1:0] win_tx_members,
    // builder commands
    input  logic                           tx_win_alloc_p,
    input  win_alloc_t                     tx_win_alloc,
    input  logic                           tx_win_take_p,
    input  logic                           tx_win_replay_wr_p,
    input  logic        [       RingW-1:0] tx_win_replay_wr_data,
    input  logic        [  ReplayPtrW-1:0] tx_win_replay_rd_ptr,
    output logic        [       RingW-1:0] win_tx_replay_rd_data,
    // responses
    input  logic                           rx_win_rsp_p,
    input  host_rsp_t                      rx_win_rsp,
    // completions
    output logic                           win_cpl_valid,
    output logic        [       ChanW-1:0] win_cpl_chan,
    output chan_cpl_t                      win_cpl,
    output logic                           win_link_error_p,
    output logic                           win_power_fail_p
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned Slots = WindowDepth;
  localparam logic [ReplayCountW-1:0] ReplaySize = ReplayCountW'(ReplayWords);

  // ==========================================================================
  // Slot table and pointers
  // ==========================================================================

  pkt_op_e                                  slot_op_q       [      Slots];
  logic       [        LenW-1:0]            slot_len_q      [      Slots];
  logic       [    RegAddrW-1:0]            slot_addr_q     [      Slots];
  logic       [       ChanW-1:0]            slot_chan_q     [      Slots];
  logic       [  ReplayPtrW-1:0]            slot_ptr_q      [      Slots];
  logic       [    AttemptW-1:0]            slot_attempts_q [      Slots];
  logic       [       Slots-1:0]            slot_acked_q;
  resp_code_e                               slot_code_q     [      Slots];
  logic       [  NumDomains-1:0]            slot_mask_q     [      Slots];
  logic       [  NumDomains-1:0]            slot_member_q   [      Slots];
  logic       [       Slots-1:0]            slot_done;

  logic       [        SeqW-1:0]            head_seq_q;
  logic       [        SeqW-1:0]            tail_seq_q;
  logic       [        SeqW-1:0]            resend_seq_q;
  logic       [        SeqW-1:0]            head_seq_d;
  logic       [        SeqW-1:0]            tail_seq_d;
  logic       [        SeqW-1:0]            resend_seq_d;
  logic       [   WinCountW-1:0]            count;
  logic       [       SlotW-1:0]            head_slot;
  logic       [       SlotW-1:0]            tail_slot;
  logic       [       SlotW-1:0]            young_slot;
  logic       [       SlotW-1:0]            resend_slot;
  logic                                     empty_q;
  logic                                     room_q;

  logic       [  ReplayPtrW-1:0]            replay_wr_ptr_q;
  logic       [ReplayCountW-1:0]            replay_free_q;
  logic       [       RingW-1:0]            replay_mem_q    [ReplayWords];
  logic       [  MaxReadLen-1:0][RingW-1:0] rdata_q;

  logic                                     sync_need_q;
  logic                                     sync_fail_q;
  logic                                     flush_q;
  logic                                     flushing;
  logic       [    TimeoutW-1:0]            timer_q;

  assign count       = WinCountW'(tail_seq_q - head_seq_q);
  assign head_slot   = head_seq_q[SlotW-1:0];
  assign tail_slot   = tail_seq_q[SlotW-1:0];
  assign young_slot  = tail_slot - 1'b1;
  assign resend_slot = resend_seq_q[SlotW-1:0];
  assign flushing    = flush_q || !dom_pwr_on;

  // ==========================================================================
  // Resend and give-up
  // ==========================================================================

  logic                resend_pending;
  logic                give_up;
  logic [AttemptW-1:0] attempt_limit;

  // A limit of zero behaves as one attempt
  assign attempt_limit = (cfg_attempt_limit == '0) ? AttemptW'(1) : cfg_attempt_limit;
  assign resend_pending = (resend_seq_q != tail_seq_q);
  assign give_up = resend_pending && !flushing && (slot_attempts_q[resend_slot] >= attempt_limit);

  // ==========================================================================
  // Response decode
  // ==========================================================================

  logic [      SeqW-1:0] rsp_ack;
  logic [      SeqW-1:0] rsp_dist;
  logic [NumDomains-1:0] rsp_member;
  logic                  rsp_counted;
  logic                  rsp_status;
  logic                  rsp_nack;
  logic                  rsp_rdata;
  logic [     Slots-1:0] ack_hit;
  logic [     SlotW-1:0] slot_pos    [Slots];
  logic [     Slots-1:0] slot_live_q;
  logic                  timeout_hit;
  logic                  rewind;
  logic [      SeqW-1:0] rewind_seq;
  logic [NumDomains-1:0] counted_q;
  logic [      SeqW-1:0] sync_seq_q;

  // The group window follows the group acknowledgement of the member that
  // sent the response
  assign rsp_ack    = Group ? rx_win_rsp.gack : rx_win_rsp.seq;
  assign rsp_dist   = rsp_ack - head_seq_q;
  assign rsp_member = Group ? (NumDomains'(1) << rx_win_rsp.src) : '1;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_pos[s] = SlotW'(s) - head_slot;
    end
  end

  // A member that may still hold the acknowledgement of an earlier group is
  // trusted only once it reports exactly one past the last GSYNC, which is
  // the state that GSYNC would have left it in
  assign rsp_counted = !Group || ((counted_q & rsp_member) != '0) ||
      (rx_win_rsp.gack == sync_seq_q + 1'b1);

  assign rsp_status = rx_win_rsp_p && (rx_win_rsp.op == OP_STATUS) && !flushing &&
      rsp_counted && (rsp_dist <= SeqW'(count));
  assign rsp_nack = rx_win_rsp_p && (rx_win_rsp.op == OP_NACK) && !flushing && !empty_q &&
      (!Group || ((win_tx_members & rsp_member) != '0));

  // Only the youngest entry can be a READ, because a READ is a barrier
  assign rsp_rdata = !Group && rx_win_rsp_p && (rx_win_rsp.op == OP_RDATA) && !flushing &&
      !empty_q && (slot_op_q[young_slot] == OP_READ) && !slot_acked_q[young_slot] &&
      (rx_win_rsp.seq == tail_seq_q - 1'b1);

  // STATUS retires WRITE and SYNC entries older than its seq, never a READ.
  // A group entry is acknowledged member by member.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      if (Group) begin
        ack_hit[s] = rsp_status && (SeqW'(slot_pos[s]) < rsp_dist) &&
            (slot_op_q[s] != OP_READ) && ((slot_mask_q[s] & ~slot_member_q[s] & rsp_member) != '0);
        slot_done[s] = ((slot_mask_q[s] & ~slot_member_q[s]) == '0);
      end else begin
        ack_hit[s] = rsp_status && (SeqW'(slot_pos[s]) < rsp_dist) &&
            (slot_op_q[s] != OP_READ) && !slot_acked_q[s];
        slot_done[s] = slot_acked_q[s];
      end
    end
  end

  assign timeout_hit = !empty_q && !flushing && (timer_q >= cfg_response_timeout);
  // Everything older than a NACK's seq was applied, so the resend starts
  // there. A NACK older than the window restarts from the oldest.
  always_comb begin
    rewind = timeout_hit;
    rewind_seq = head_seq_q;
    if (rsp_nack && !rsp_counted) begin
      rewind = 1'b1;
    end else if (rsp_nack) begin
      if (rsp_dist < SeqW'(count)) begin
        rewind = 1'b1;
        rewind_seq = rsp_ack;
      end else if (rsp_dist > SeqW'(count)) begin
        rewind = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Retire engine, one entry per cycle
  // ==========================================================================

  logic                    retire;
  logic [ReplayCountW-1:0] retire_words;
  logic [ReplayCountW-1:0] alloc_words;

  assign retire = !empty_q && (flushing || slot_done[head_slot]);
  assign retire_words = (retire && slot_op_q[head_slot] == OP_WRITE) ?
      ReplayCountW'(slot_len_q[head_slot]) : '0;
  assign alloc_words = (tx_win_alloc_p && tx_win_alloc.op == OP_WRITE) ?
      ReplayCountW'(tx_win_alloc.len) : '0;

  // Code and data are given as held, and the host clears them behind its
  // completion register when link_error is set. The power inputs then reach
  // only the valid and link_error bits.
  always_comb begin
    win_cpl_valid = retire && (slot_op_q[head_slot] != OP_SYNC);
    win_cpl_chan = slot_chan_q[head_slot];
    win_cpl = '0;
    win_cpl.op = slot_op_q[head_slot];
    win_cpl.link_error = flushing;
    win_cpl.code = slot_code_q[head_slot];
    if (slot_op_q[head_slot] == OP_READ) begin
      win_cpl.rdata = rdata_q;
    end
  end

  // ==========================================================================
  // Pointer updates
  // ==========================================================================

  assign head_seq_d = head_seq_q + SeqW'(retire);
  assign tail_seq_d = tail_seq_q + SeqW'(tx_win_alloc_p);

  always_comb begin
    resend_seq_d = resend_seq_q;
    if (tx_win_take_p) begin
      resend_seq_d = resend_seq_q + 1'b1;
    end
    if (tx_win_alloc_p && resend_seq_q == tail_seq_q) begin
      resend_seq_d = tail_seq_d;
    end
    if (rewind) begin
      resend_seq_d = rewind_seq;
    end
    if (retire && resend_seq_d == head_seq_q) begin
      resend_seq_d = head_seq_d;
    end
    if (flushing || give_up) begin
      resend_seq_d = tail_seq_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seq_q   <= '0;
      tail_seq_q   <= '0;
      resend_seq_q <= '0;
    end else begin
      head_seq_q   <= head_seq_d;
      tail_seq_q   <= tail_seq_d;
      resend_seq_q <= resend_seq_d;
    end
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        slot_op_q[s]       <= OP_WRITE;
        slot_len_q[s]      <= '0;
        slot_addr_q[s]     <= '0;
        slot_chan_q[s]     <= '0;
        slot_ptr_q[s]      <= '0;
        slot_attempts_q[s] <= '0;
        slot_code_q[s]     <= RESP_OK;
        slot_mask_q[s]     <= '0;
        slot_member_q[s]   <= '0;
      end
      slot_acked_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (tx_win_alloc_p && tail_slot == SlotW'(s)) begin
          slot_op_q[s]       <= tx_win_alloc.op;
          slot_len_q[s]      <= tx_win_alloc.len;
          slot_addr_q[s]     <= tx_win_alloc.addr;
          slot_chan_q[s]     <= tx_win_alloc.chan;
          slot_ptr_q[s]      <= replay_wr_ptr_q;
          slot_attempts_q[s] <= AttemptW'(1);
          slot_acked_q[s]    <= 1'b0;
          slot_code_q[s]     <= RESP_OK;
          slot_mask_q[s]     <= Group ? tx_win_alloc.mask : '0;
          slot_member_q[s]   <= '0;
        end else begin
          if (tx_win_take_p && resend_slot == SlotW'(s) && slot_attempts_q[s] != '1) begin
            slot_attempts_q[s] <= slot_attempts_q[s] + 1'b1;
          end
          if (Group && ack_hit[s]) begin
            slot_member_q[s] <= slot_member_q[s] | rsp_member;
            if (rx_win_rsp.code > slot_code_q[s]) begin
              slot_code_q[s] <= rx_win_rsp.code;
            end
          end else if (ack_hit[s] || (rsp_rdata && young_slot == SlotW'(s))) begin
            slot_acked_q[s] <= 1'b1;
            slot_code_q[s]  <= rx_win_rsp.code;
          end
        end
      end
    end
  end

  // Read data of the one outstanding READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (rsp_rdata) begin
      rdata_q <= rx_win_rsp.rdata;
    end
  end

  // ==========================================================================
  // Replay buffer
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wr_ptr_q <= '0;
    end else if (tx_win_replay_wr_p) begin
      replay_wr_ptr_q <= replay_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_free_q <= ReplaySize;
    end else if (retire || tx_win_alloc_p) begin
      replay_free_q <= replay_free_q + retire_words - alloc_words;
    end
  end

  // Payload words hold no control state and are not reset
  always_ff @(posedge clk) begin
    if (tx_win_replay_wr_p) begin
      replay_mem_q[replay_wr_ptr_q] <= tx_win_replay_wr_data;
    end
  end

  assign win_tx_replay_rd_data = replay_mem_q[tx_win_replay_rd_ptr];

  // ==========================================================================
  // Group acknowledgement state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_seq_q <= '0;
    end else if (Group && tx_win_alloc_p && tx_win_alloc.op == OP_SYNC) begin
      sync_seq_q <= tail_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
    end else if (Group && tx_win_alloc_p && tx_win_alloc.op == OP_SYNC) begin
      counted_q <= '0;
    end else if (Group && rx_win_rsp_p && rsp_counted &&
                 (rx_win_rsp.op == OP_STATUS || rx_win_rsp.op == OP_NACK)) begin
      counted_q <= counted_q | rsp_member;
    end
  end

  // Outstanding slots are flagged in flops, because the group window's power
  // input is taken from the members of these slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else if (Group && (tx_win_alloc_p || retire)) begin
      for (int s = 0; s < Slots; s++) begin
        if (tx_win_alloc_p && tail_slot == SlotW'(s)) begin
          slot_live_q[s] <= 1'b1;
        end else if (retire && head_slot == SlotW'(s)) begin
          slot_live_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    win_tx_members = '0;
    for (int s = 0; s < Slots; s++) begin
      if (Group && slot_live_q[s]) begin
        win_tx_members |= slot_mask_q[s];
      end
    end
  end

  // ==========================================================================
  // Link state
  // ==========================================================================

  logic [WinCountW-1:0] count_d;
  logic                 sync_alloc;
  logic                 discard_alloc;

  assign count_d = WinCountW'(tail_seq_d - head_seq_d);
  assign sync_alloc = tx_win_alloc_p && (tx_win_alloc.op == OP_SYNC);
  assign discard_alloc = tx_win_alloc_p && tx_win_alloc.discard;

  // A power loss or a give-up fails everything and asks for SYNC. The flush
  // runs on after a short power loss until every entry has failed. A request
  // failed without a send still takes a seq, so SYNC follows it too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_need_q <= 1'b1;
    end else if (give_up || !dom_pwr_on || sync_alloc || discard_alloc) begin
      sync_need_q <= give_up || !dom_pwr_on || discard_alloc;
    end
  end

  // A SYNC out of attempts fails the request that waits behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_fail_q <= 1'b0;
    end else if (give_up || !dom_pwr_on || discard_alloc) begin
      sync_fail_q <= give_up && dom_pwr_on && (slot_op_q[head_slot] == OP_SYNC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= (flush_q || give_up || discard_alloc || !dom_pwr_on) && (count_d != '0);
    end
  end

  // Completions failed while the power is low, or by the flush that a power
  // loss started, are power failures
  logic power_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_flush_q <= 1'b0;
    end else begin
      power_flush_q <= (power_flush_q || !dom_pwr_on) && (count_d != '0);
    end
  end

  // No retirement of the oldest for the programmed time starts a resend
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (empty_q || flushing || retire || rewind) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Occupancy flags from flops, because the builder's ready outputs depend
  // on them through the arbiter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= 1'b1;
      room_q  <= 1'b1;
    end else begin
      empty_q <= (count_d == '0);
      room_q  <= (count_d < WinCountW'(WindowDepth));
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign win_tx_room = room_q;
  assign win_tx_free_words = replay_free_q;
  assign win_tx_barrier = !empty_q &&
      ((slot_op_q[young_slot] == OP_SYNC) || (slot_op_q[young_slot] == OP_READ));
  assign win_tx_sync_need = sync_need_q;
  assign win_tx_discard = flushing || sync_fail_q;
  assign win_tx_empty = empty_q;
  assign win_tx_resend_ready = resend_pending && !flushing && !give_up;
  assign win_tx_tail_seq = tail_seq_q;

  always_comb begin
    win_tx_resend.op   = slot_op_q[resend_slot];
    win_tx_resend.seq  = resend_seq_q;
    win_tx_resend.len  = slot_len_q[resend_slot];
    win_tx_resend.addr = slot_addr_q[resend_slot];
    win_tx_resend.ptr  = slot_ptr_q[resend_slot];
    win_tx_resend.mask = Group ? slot_mask_q[resend_slot] : '0;
  end

  assign win_link_error_p = give_up;
  assign win_power_fail_p = !Group && win_cpl_valid && (power_flush_q || !dom_pwr_on);

endmodule
