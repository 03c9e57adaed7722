// ============================================================================
// jlb_regs_faillog.sv
// Fail log FIFO behind the register block
// ============================================================================

module jlb_regs_faillog
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              sched_log_push_p,
    input  fail_log_entry_t                   sched_log_entry,
    input  logic                              regs_log_pop_p,
    output logic                              log_regs_taken_p,
    output logic                              log_regs_valid,
    output logic                              log_regs_overflow,
    output fail_log_entry_t                   log_regs_head,
    output logic            [$clog2(Depth):0] log_regs_level
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LevelW = PtrW + 1;

  fail_log_entry_t              mem_q    [Depth];
  logic            [  PtrW-1:0] wr_ptr_q;
  logic            [  PtrW-1:0] rd_ptr_q;
  logic            [LevelW-1:0] level_q;
  logic                         full;
  logic                         push;
  logic                         pop;

  assign full = (level_q == LevelW'(Depth));
  assign pop  = regs_log_pop_p && (level_q != '0);
  assign push = sched_log_push_p && (!full || pop);

  always_ff @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= sched_log_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q          <= '0;
      rd_ptr_q          <= '0;
      level_q           <= '0;
      log_regs_overflow <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      level_q <= level_q + LevelW'(push) - LevelW'(pop);

      // An entry that finds the log full is dropped and flagged until the
      // log has been emptied.
      if (sched_log_push_p && !push) log_regs_overflow <= 1'b1;
      else if (pop && (level_q == LevelW'(1)) && !push) log_regs_overflow <= 1'b0;
    end
  end

  assign log_regs_taken_p = push;
  assign log_regs_valid   = (level_q != '0);
  assign log_regs_head    = mem_q[rd_ptr_q];
  assign log_regs_level   = level_q;

endmodule
