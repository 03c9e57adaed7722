// ============================================================================
// jlb_tb_plant_chains.sv
// Behavioral scan chains for long-chain runs
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_plant_chains #(
    parameter int unsigned NumChains = 512,
    parameter int unsigned MaxLen    = 256
) (
    input  logic                        gclk,
    input  logic                        active,
    input  int unsigned                 chain_len,
    input  logic                        scan_en,
    input  logic        [NumChains-1:0] scan_in,
    input  logic                        fault_enable,
    input  int unsigned                 fault_chain,
    input  int unsigned                 fault_flop,
    output logic        [NumChains-1:0] scan_out
);

  bit flop[NumChains][MaxLen];
  bit next[NumChains][MaxLen];

  // Capture mixes each flop with its successor in the chain and with the same
  // flop of the next chain, as the generator's chain model does.
  always @(posedge gclk) begin
    if (active) begin
      for (int c = 0; c < NumChains; c++) begin
        for (int i = 0; i < chain_len; i++) begin
          if (scan_en) next[c][i] = (i == 0) ? scan_in[c] : flop[c][i-1];
          else next[c][i] = flop[c][i] ^ flop[c][(i+1)%chain_len] ^ flop[(c+1)%NumChains][i];
        end
      end
      // The faulty flop captures the inverse of its value
      if (fault_enable && !scan_en && fault_chain < NumChains && fault_flop < chain_len)
        next[fault_chain][fault_flop] = !next[fault_chain][fault_flop];
      for (int c = 0; c < NumChains; c++) begin
        for (int i = 0; i < chain_len; i++) flop[c][i] = next[c][i];
        scan_out[c] <= next[c][chain_len-1];
      end
    end
  end

  initial scan_out = '0;

endmodule
