// ============================================================================
// jlb_cmp_fail_fifo.sv
// Fail log FIFO with running entry index
// ============================================================================

module jlb_cmp_fail_fifo
  import jlb_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear_p,
    input  logic                         push_p,
    input  fail_entry_t                  push_entry,
    input  logic                         push_chain,
    input  logic                         remove_p,
    input  logic        [FailIndexW-1:0] remove_index,
    output logic                         removed_p,
    output logic                         head_valid,
    output fail_entry_t                  head,
    output logic                         head_chain,
    output logic        [FailIndexW-1:0] head_index,
    output logic        [FailCountW-1:0] count,
    output logic                         full
);

  localparam int unsigned PtrW = $clog2(FailFifoDepth);

  fail_entry_t                     entries_q     [FailFifoDepth];
  logic        [FailFifoDepth-1:0] chain_q;
  logic        [   FailIndexW-1:0] write_index_q;
  logic        [   FailIndexW-1:0] read_index_q;
  logic        [   FailCountW-1:0] count_q;
  logic                            pop;
  logic                            push;

  // A remove names the entry it retires, so a repeated request after the
  // entry has gone does nothing.
  assign pop  = remove_p & (count_q != '0) & (remove_index == read_index_q);
  assign push = push_p & (count_q != FailCountW'(FailFifoDepth));

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[write_index_q[PtrW-1:0]] <= push_entry;
    end
  end

  // Chain flags beside the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else if (push) begin
      chain_q[write_index_q[PtrW-1:0]] <= push_chain;
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else if (clear_p) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else begin
      if (push) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign head_valid = (count_q != '0);
  // Zero when empty, so a read of an empty log returns known data
  assign head       = head_valid ? entries_q[read_index_q[PtrW-1:0]] : '0;
  assign head_chain = head_valid & chain_q[read_index_q[PtrW-1:0]];
  assign head_index = read_index_q;
  assign removed_p  = pop;
  assign count      = count_q;
  assign full       = (count_q == FailCountW'(FailFifoDepth));

endmodule
