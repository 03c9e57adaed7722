// ============================================================================
// jlb_tb_mem_pkg.sv
// Types of the testbench memory collars
// ============================================================================

package jlb_tb_mem_pkg;

  localparam int unsigned MaxMemories = 8;
  localparam int unsigned MaxFaults = 16;
  localparam int unsigned ReadLatencyMax = 4;
  localparam int unsigned RepairW = 41;
  localparam int unsigned MaxExtraStages = 64;

  typedef enum logic [1:0] {
    FaultStuck      = 2'd0,
    FaultTransition = 2'd1,
    FaultCoupling   = 2'd2,
    FaultAlias      = 2'd3
  } fault_kind_e;

  // Stuck-at: address, bit_index, value. Transition: address, bit_index,
  // rising. Coupling: aggressor in address and bit_index, victim and
  // victim_bit, inversion or forced value. Alias: address reaches victim.
  typedef struct packed {
    fault_kind_e kind;
    logic [15:0] address;
    logic [5:0]  bit_index;
    logic        value;
    logic        rising;
    logic        inversion;
    logic [15:0] victim;
    logic [5:0]  victim_bit;
  } mem_fault_t;

  typedef struct packed {
    logic [16:0] words;
    logic [6:0]  width;
    logic [1:0]  col_bits;
    logic [2:0]  latency;
  } mem_geometry_t;

  typedef enum logic [1:0] {
    ChainGood   = 2'd0,
    ChainBroken = 2'd1,
    ChainStuck  = 2'd2
  } chain_fault_kind_e;

  typedef struct packed {
    chain_fault_kind_e kind;
    logic [5:0]        stage;
    logic              value;
  } chain_fault_t;

endpackage
