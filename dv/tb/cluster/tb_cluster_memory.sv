// ============================================================================
// tb_cluster_memory.sv
// Behavioral memory collars and SRAMs of one domain
// ============================================================================

module tb_cluster_memory
  import jlb_pkg::*;
(
    input  logic                                clk,
    input  logic                                dom_mem_test_en,
    input  logic        [         MemIdxW-1:0]  dom_mem_sel,
    input  logic        [        MemAddrW-1:0]  dom_mem_addr,
    input  logic                                dom_mem_we,
    input  logic                                dom_mem_re,
    input  logic        [        MemDataW-1:0]  dom_mem_wdata,
    output logic        [        MemDataW-1:0]  dom_mem_rdata,
    input  int unsigned                         read_latency   [NumMemories],
    input  logic                                stuck_en,
    input  int unsigned                         stuck_memory,
    input  int unsigned                         stuck_address,
    input  int unsigned                         stuck_bit,
    input  logic                                stuck_value
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [MemDataW-1:0] cells   [NumMemories][int unsigned];
  logic [MemDataW-1:0] slots_q [ReadLatMax];
  int unsigned         writes;
  int unsigned         reads;

  initial begin
    for (int n = 0; n < ReadLatMax; n++) slots_q[n] = '0;
    writes = 0;
    reads  = 0;
  end

  function automatic logic [MemDataW-1:0] stored_word(input int unsigned memory,
                                               input int unsigned address);
    logic [MemDataW-1:0] word;
    word = cells[memory].exists(address) ? cells[memory][address] : '0;
    if (stuck_en && memory == stuck_memory && address == stuck_address)
      word[stuck_bit] = stuck_value;
    return word;
  endfunction

  // ==========================================================================
  // Bus
  // ==========================================================================

  // A write is applied at the end of its cycle, and a read returns the word
  // read latency cycles later, so a read after a write of the same address
  // sees the new word
  always @(posedge clk) begin
    int unsigned latency;
    for (int n = 0; n < ReadLatMax - 1; n++) slots_q[n] <= slots_q[n+1];
    slots_q[ReadLatMax-1] <= 'x;
    if (dom_mem_test_en && dom_mem_we) begin
      cells[dom_mem_sel][dom_mem_addr] = dom_mem_wdata;
      writes++;
    end
    if (dom_mem_test_en && dom_mem_re) begin
      latency = read_latency[dom_mem_sel];
      slots_q[latency-1] <= stored_word(dom_mem_sel, dom_mem_addr);
      reads++;
    end
  end

  assign dom_mem_rdata = slots_q[0];

endmodule
