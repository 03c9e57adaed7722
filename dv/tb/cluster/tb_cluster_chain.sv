// ============================================================================
// tb_cluster_chain.sv
// Behavioral repair chain of one domain
// ============================================================================

module tb_cluster_chain
  import jlb_pkg::*;
(
    input  logic                           clk,
    input  logic                           dom_rep_shift,
    input  logic                           dom_rep_si,
    input  logic                           dom_rep_update,
    output logic                           dom_rep_so,
    input  int unsigned                    chain_len,
    input  logic                           break_en,
    input  int unsigned                    break_stage
);

  // ==========================================================================
  // Shift and update stages
  // ==========================================================================

  logic [RepairLenMax-1:0] shift_q;
  logic [RepairLenMax-1:0] update_q;
  int unsigned             shifts;
  int unsigned             updates;

  initial begin
    shift_q  = '0;
    update_q = '0;
    shifts   = 0;
    updates  = 0;
  end

  // Stage chain_len - 1 takes the serial input; a broken stage always takes 0
  always @(posedge clk) begin
    if (dom_rep_shift) begin
      for (int n = 0; n < RepairLenMax; n++) begin
        if (n == chain_len - 1) shift_q[n] <= dom_rep_si;
        else if (n < chain_len - 1) shift_q[n] <= shift_q[n+1];
        if (break_en && n == break_stage) shift_q[n] <= 1'b0;
      end
      shifts++;
    end
    if (dom_rep_update) begin
      update_q <= shift_q;
      updates++;
    end
  end

  assign dom_rep_so = shift_q[0];

endmodule
