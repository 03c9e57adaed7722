// ============================================================================
// jlb_tb_mem_domain.sv
// Memory collars and repair chain of one domain
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_mem_domain
  import jlb_tb_mem_pkg::*;
(
    input  logic        clk,
    input  logic        gclk,
    input  logic        pwr_on,
    input  logic        iso_req,
    input  logic        rst_req,
    input  logic        test_en,
    input  logic [ 2:0] sel,
    input  logic [15:0] addr,
    input  logic        we,
    input  logic        re,
    input  logic [63:0] wdata,
    output logic [63:0] rdata,
    input  logic        rep_shift,
    input  logic        rep_update,
    input  logic        rep_si,
    output logic        rep_so
);

  // ==========================================================================
  // Settings, written by the tests
  // ==========================================================================

  // Settings are written by the bench at time zero, so their defaults are
  // initial values rather than an initial block
  int unsigned   num_memories                    = 0;
  mem_geometry_t geometry          [MaxMemories] = '{default: mem_geometry_t'{17'd16, 7'd8, 2'd0, 3'd1}};
  mem_fault_t    fault_table       [MaxMemories] [MaxFaults];
  int unsigned   num_faults        [MaxMemories] = '{default: 0};
  chain_fault_t  collar_chain_fault[MaxMemories] = '{default: chain_fault_t'{ChainGood, 6'd0, 1'b0}};
  int unsigned   extra_stages                    = 0;
  logic   [63:0] rdata_stuck_mask                = '0;
  logic   [63:0] rdata_stuck_value               = '0;
  logic          check_enable                    = 1'b0;
  logic          memory_allowed                  = 1'b0;
  logic          repair_allowed                  = 1'b0;
  logic          storage_clear                   = 1'b0;

  task automatic set_geometry(input int unsigned m, input int unsigned words,
                              input int unsigned width, input int unsigned col_bits,
                              input int unsigned latency);
    geometry[m] = '{words: 17'(words), width: 7'(width), col_bits: 2'(col_bits),
                    latency: 3'(latency)};
    if (m + 1 > num_memories) num_memories = m + 1;
  endtask

  task automatic add_fault(input int unsigned m, input mem_fault_t fault);
    if (num_faults[m] >= MaxFaults) $fatal(1, "%m: more than %0d faults on memory %0d", MaxFaults, m);
    fault_table[m][num_faults[m]] = fault;
    num_faults[m]++;
  endtask

  task automatic clear_faults();
    for (int m = 0; m < MaxMemories; m++) num_faults[m] = 0;
  endtask

  // Every word and spare back to zero, repair registers kept
  task automatic clear_storage();
    storage_clear = 1'b1;
    #0;
    storage_clear = 1'b0;
  endtask

  // Stage 0 drives rep_so. Collar m holds stages 41m to 41m + 40 and the
  // extra stages follow the last collar.
  task automatic set_chain_fault(input chain_fault_kind_e kind, input int unsigned stage,
                                 input logic value);
    int unsigned m;

    m = stage / RepairW;
    if (m >= num_memories) $fatal(1, "%m: chain stage %0d is not in a collar", stage);
    collar_chain_fault[m] = '{kind: kind, stage: 6'(stage % RepairW), value: value};
  endtask

  task automatic clear_chain();
    for (int m = 0; m < MaxMemories; m++)
      collar_chain_fault[m] = '{kind: ChainGood, stage: '0, value: 1'b0};
    extra_stages = 0;
  endtask

  function automatic int unsigned chain_length();
    return RepairW * num_memories + extra_stages;
  endfunction

  // ==========================================================================
  // Collars
  // ==========================================================================

  logic [MaxMemories-1:0][63:0]      collar_rdata;
  logic [MaxMemories-1:0]            collar_valid;
  logic [MaxMemories-1:0]            collar_si;
  logic [MaxMemories-1:0]            collar_so;
  logic [MaxMemories-1:0]            present;
  logic [MaxMemories-1:0][RepairW-1:0] repair_shift;
  logic [MaxMemories-1:0][RepairW-1:0] repair_loaded;
  logic [MaxExtraStages-1:0]         extra_q;
  logic                              extra_out;

  for (genvar m = 0; m < MaxMemories; m++) begin : g_collar
    assign present[m] = m < num_memories;
    assign collar_si[m] = (m + 1 == num_memories) ? extra_out :
        (m + 1 < MaxMemories ? collar_so[(m+1)%MaxMemories] : 1'b0);

    jlb_tb_mem_collar #(
        .Index(m)
    ) u_collar (
        .clk            (clk),
        .gclk           (gclk),
        .pwr_on         (pwr_on),
        .check_enable   (check_enable),
        .memory_allowed (memory_allowed),
        .repair_allowed (repair_allowed),
        .iso_req        (iso_req),
        .rst_req        (rst_req),
        .present        (present[m]),
        .storage_clear  (storage_clear),
        .geometry       (geometry[m]),
        .faults         (fault_table[m]),
        .num_faults     (num_faults[m]),
        .chain_fault    (collar_chain_fault[m]),
        .test_en        (test_en),
        .sel            (sel),
        .addr           (addr),
        .we             (we),
        .re             (re),
        .wdata          (wdata),
        .rdata          (collar_rdata[m]),
        .rdata_valid    (collar_valid[m]),
        .rep_shift      (rep_shift),
        .rep_update     (rep_update),
        .rep_si         (collar_si[m]),
        .chain_si       (rep_si),
        .rep_so         (collar_so[m]),
        .repair_shift_q (repair_shift[m]),
        .repair_update_q(repair_loaded[m])
    );
  end

  // Extra stages between rep_si and the last collar
  always @(posedge gclk or negedge pwr_on) begin
    if (!pwr_on) extra_q <= '0;
    else if (rep_shift) begin
      extra_q <= extra_q >> 1;
      if (extra_stages != 0) extra_q[extra_stages-1] <= rep_si;
    end
  end

  assign extra_out = extra_stages == 0 ? rep_si : extra_q[0];
  assign rep_so = num_memories == 0 ? extra_out : collar_so[0];

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Cycles with no read data carry noise, so a compare in the wrong cycle
  // fails
  logic [63:0] noise;
  logic [63:0] selected_rdata;

  always @(posedge clk) noise <= {$urandom, $urandom};

  always_comb begin
    selected_rdata = noise;
    for (int m = 0; m < MaxMemories; m++) if (collar_valid[m]) selected_rdata = collar_rdata[m];
  end

  assign rdata = (selected_rdata & ~rdata_stuck_mask) | (rdata_stuck_value & rdata_stuck_mask);

  // ==========================================================================
  // Counters
  // ==========================================================================

  longint      op_cycles;
  longint      test_en_cycles;
  int unsigned update_pulses;
  int unsigned errors;

  always @(posedge clk) begin
    if (test_en) test_en_cycles++;
    if (we || re) op_cycles++;
    if (rep_update) update_pulses++;
    if (check_enable && $countones(collar_valid) > 1) begin
      errors++;
      $error("%m: read data from two collars in one cycle");
    end
  end

endmodule
