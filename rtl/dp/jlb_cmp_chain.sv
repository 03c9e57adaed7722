// ============================================================================
// jlb_cmp_chain.sv
// Chain parity, chain snapshot and chain buffer
// ============================================================================

module jlb_cmp_chain
  import jlb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear_p,
    // Sample stage
    input  logic                   sample_valid,
    input  logic                   sample_end,
    input  logic [  NumChains-1:0] sample,
    input  logic [  NumChains-1:0] mask,
    // Window end and compare
    input  logic                   snapshot_take,
    input  logic                   compare_p,
    input  logic                   push_p,
    input  logic                   pop_p,
    // Buffer head
    output logic [  NumChains-1:0] head,
    output logic [ChainCountW-1:0] count,
    output logic                   full
);

  // ==========================================================================
  // Parity register
  // ==========================================================================

  // The first unload slot of a window overwrites the parity instead of
  // adding to it, so no cycle is spent clearing it between windows.
  logic                 first_q;
  logic [NumChains-1:0] parity_q;
  logic [NumChains-1:0] parity_kept;
  logic [NumChains-1:0] observed;

  assign observed    = sample & ~mask;
  assign parity_kept = first_q ? '0 : parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
    end else if (clear_p) begin
      first_q <= 1'b1;
    end else if (sample_valid) begin
      first_q <= sample_end;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      parity_q <= parity_kept ^ observed;
    end
  end

  // ==========================================================================
  // Chain snapshot
  // ==========================================================================

  logic [NumChains-1:0] snapshot_q;

  always_ff @(posedge clk) begin
    if (snapshot_take) begin
      snapshot_q <= parity_q;
    end
  end

  // ==========================================================================
  // Chain buffer
  // ==========================================================================

  // Every compare of a chain session writes the snapshot into the entry at
  // the write pointer, which is free while the buffer is not full, so the
  // late compare result and the removes reach only the pointers and the
  // count. A push sees the count before a pop in the same cycle, as in the
  // fail log.
  logic [  NumChains-1:0] entries_q   [ChainBufDepth];
  logic [ChainCountW-1:0] count_q;
  logic                   write_ptr_q;
  logic                   read_ptr_q;
  logic                   entry_write;
  logic                   push;
  logic                   pop;

  assign entry_write = compare_p & (count_q != ChainCountW'(ChainBufDepth));
  assign push        = push_p & (count_q != ChainCountW'(ChainBufDepth));
  assign pop         = pop_p & (count_q != '0);

  always_ff @(posedge clk) begin
    if (entry_write) begin
      entries_q[write_ptr_q] <= snapshot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= '0;
    end else if (clear_p) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= ~write_ptr_q;
      end
      if (pop) begin
        read_ptr_q <= ~read_ptr_q;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Zero when empty, so a read of an empty buffer returns known data
  assign head  = (count_q != '0) ? entries_q[read_ptr_q] : '0;
  assign count = count_q;
  assign full  = (count_q == ChainCountW'(ChainBufDepth));

endmodule
