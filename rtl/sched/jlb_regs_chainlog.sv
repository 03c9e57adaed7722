// ============================================================================
// jlb_regs_chainlog.sv
// Chain vector FIFO beside the fail log
// ============================================================================

module jlb_regs_chainlog
  import jlb_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_chain_offer_p,
    input  logic [  NumChains-1:0] sched_chain_vector,
    input  logic                   regs_chain_pop_p,
    output logic                   chain_regs_kept_p,
    output logic                   chain_regs_overflow,
    output logic [  NumChains-1:0] chain_regs_head,
    output logic [$clog2(Depth):0] chain_regs_level
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LevelW = PtrW + 1;
  localparam int unsigned MaxStorageBits = 4096;

  if ((Depth < 2) || (Depth != (1 << PtrW))) begin : gen_depth_check
    $error("jlb_regs_chainlog: Depth must be a power of two of at least 2");
  end

  if (NumChains * Depth > MaxStorageBits) begin : gen_size_check
    $error("jlb_regs_chainlog: storage over 4096 bits must use a RAM wrapper");
  end

  // ==========================================================================
  // Pointers and level
  // ==========================================================================

  logic [NumChains-1:0] mem_q    [Depth];
  logic [     PtrW-1:0] wr_ptr_q;
  logic [     PtrW-1:0] rd_ptr_q;
  logic [   LevelW-1:0] level_q;
  logic                 full;
  logic                 push;
  logic                 pop;

  // A pop in the cycle of the offer frees the place the offer needs
  assign full = (level_q == LevelW'(Depth));
  assign pop  = regs_chain_pop_p && (level_q != '0);
  assign push = regs_chain_offer_p && (!full || pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q            <= '0;
      rd_ptr_q            <= '0;
      level_q             <= '0;
      chain_regs_overflow <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      level_q <= level_q + LevelW'(push) - LevelW'(pop);

      if (regs_chain_offer_p && !push) chain_regs_overflow <= 1'b1;
      else if (pop && (level_q == LevelW'(1)) && !push) chain_regs_overflow <= 1'b0;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && (wr_ptr_q == PtrW'(i))) mem_q[i] <= sched_chain_vector;
    end
  end

  assign chain_regs_kept_p = push;
  assign chain_regs_head   = mem_q[rd_ptr_q];
  assign chain_regs_level  = level_q;

endmodule
