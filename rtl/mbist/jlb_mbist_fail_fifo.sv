// ============================================================================
// jlb_mbist_fail_fifo.sv
// Memory fail FIFO with registered head
// ============================================================================

module jlb_mbist_fail_fifo
  import jlb_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear_p,
    input  logic                             push_p,
    input  mem_fail_entry_t                  push_entry,
    input  logic                             remove_p,
    input  logic            [FailIndexW-1:0] remove_index,
    output logic                             head_valid,
    output mem_fail_entry_t                  head,
    output logic            [FailIndexW-1:0] head_index,
    output logic            [FailCountW-1:0] count,
    output logic                             full
);

  localparam int unsigned SlotW = $clog2(MemFailFifoDepth);
  localparam logic [FailCountW-1:0] DepthCount = FailCountW'(MemFailFifoDepth);

  mem_fail_entry_t                  slot_q          [MemFailFifoDepth];
  mem_fail_entry_t                  head_q;
  logic                             head_valid_q;
  logic            [FailIndexW-1:0] tail_index_q;
  logic            [FailIndexW-1:0] head_index_q;
  logic            [FailCountW-1:0] count_q;
  logic                             full_q;

  logic                             push;
  logic                             pop;
  logic            [FailIndexW-1:0] head_index_next;
  logic            [FailCountW-1:0] count_next;
  logic                             head_from_push;

  // The head index names the entry to retire, so a resent remove of an entry
  // already gone is ignored.
  assign push            = push_p && !full_q;
  assign pop             = remove_p && head_valid_q && (remove_index == head_index_q);

  assign head_index_next = pop ? head_index_q + 1'b1 : head_index_q;
  assign count_next      = count_q + FailCountW'(push) - FailCountW'(pop);

  // A push lands in the head slot when nothing older stays behind it
  assign head_from_push  = push && (count_q == FailCountW'(pop));

  // ==========================================================================
  // Entry slots
  // ==========================================================================

  for (genvar i = 0; i < MemFailFifoDepth; i++) begin : gen_slot
    always_ff @(posedge clk) begin
      if (push && (tail_index_q[SlotW-1:0] == SlotW'(i))) begin
        slot_q[i] <= push_entry;
      end
    end
  end

  // ==========================================================================
  // Indices, count and head
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_index_q <= '0;
      head_index_q <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (clear_p) begin
      tail_index_q <= '0;
      head_index_q <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (push || pop) begin
      tail_index_q <= tail_index_q + FailIndexW'(push);
      head_index_q <= head_index_next;
      count_q      <= count_next;
      full_q       <= (count_next == DepthCount);
      head_valid_q <= (count_next != '0);
    end
  end

  // The head is kept zero while empty, so a read of an empty log is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (clear_p) begin
      head_q <= '0;
    end else if (push || pop) begin
      if (head_from_push) begin
        head_q <= push_entry;
      end else if (count_next == '0) begin
        head_q <= '0;
      end else begin
        head_q <= slot_q[head_index_next[SlotW-1:0]];
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head       = head_q;
  assign head_index = head_index_q;
  assign count      = count_q;
  assign full       = full_q;

endmodule
