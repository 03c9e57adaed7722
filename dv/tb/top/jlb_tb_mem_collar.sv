// ============================================================================
// jlb_tb_mem_collar.sv
// Memory collar with behavioral SRAM, faults and repair
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_mem_collar
  import jlb_tb_mem_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                       clk,
    input  logic                       gclk,
    input  logic                       pwr_on,
    input  logic                       check_enable,
    input  logic                       memory_allowed,
    input  logic                       repair_allowed,
    input  logic                       iso_req,
    input  logic                       rst_req,
    input  logic                       present,
    input  logic                       storage_clear,
    input  mem_geometry_t              geometry,
    input  mem_fault_t                 faults      [MaxFaults],
    input  int unsigned                num_faults,
    input  chain_fault_t               chain_fault,
    // Test bus
    input  logic                       test_en,
    input  logic         [        2:0] sel,
    input  logic         [       15:0] addr,
    input  logic                       we,
    input  logic                       re,
    input  logic         [       63:0] wdata,
    output logic         [       63:0] rdata,
    output logic                       rdata_valid,
    // Repair chain
    input  logic                       rep_shift,
    input  logic                       rep_update,
    input  logic                       rep_si,
    input  logic                       chain_si,
    output logic                       rep_so,
    output logic         [RepairW-1:0] repair_shift_q  = '0,
    output logic         [RepairW-1:0] repair_update_q = '0
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Sparse, so that every collar can hold 65,536 words. Unwritten words and
  // the spares read as zero, as in the reference model.
  bit     [63:0] array         [int unsigned];
  bit     [63:0] spare_row     [2][8];
  bit            spare_col     [int unsigned];

  longint        writes;
  longint        reads;
  int unsigned   errors;

  logic          row0_en;
  logic   [15:0] row0;
  logic          row1_en;
  logic   [15:0] row1;
  logic          col_en;
  logic   [ 5:0] col;

  assign row0_en = repair_update_q[0];
  assign row0    = repair_update_q[16:1];
  assign row1_en = repair_update_q[17];
  assign row1    = repair_update_q[33:18];
  assign col_en  = repair_update_q[34];
  assign col     = repair_update_q[40:35];

  function automatic logic [63:0] width_mask();
    return geometry.width == 64 ? '1 : (64'(1) << geometry.width) - 1;
  endfunction

  function automatic int spare_of(input logic [15:0] address);
    logic [15:0] row;

    row = address >> geometry.col_bits;
    if (row0_en && row0 == row) return 0;
    if (row1_en && row1 == row) return 1;
    return -1;
  endfunction

  function automatic logic [15:0] decode(input logic [15:0] address);
    for (int k = 0; k < num_faults; k++)
      if (faults[k].kind == FaultAlias && faults[k].address == address) return faults[k].victim;
    return address;
  endfunction

  function automatic logic [63:0] apply_stuck(input logic [15:0] physical,
                                              input logic [63:0] word);
    for (int k = 0; k < num_faults; k++) begin
      if (faults[k].kind == FaultStuck && faults[k].address == physical)
        word[faults[k].bit_index] = faults[k].value;
    end
    return word;
  endfunction

  function automatic logic [2:0] column_of(input logic [15:0] address);
    return 3'(address & ((16'(1) << geometry.col_bits) - 1));
  endfunction

  // Cell faults act on the physical word, couplings after the aggressor
  // word has been written
  task automatic write_word(input logic [15:0] address, input logic [63:0] data);
    int           spare;
    logic [15:0]  physical;
    logic [63:0]  old;
    logic [63:0]  new_word;
    logic [63:0]  victim;

    data &= width_mask();
    if (col_en) spare_col[address] = data[col];
    spare = spare_of(address);
    if (spare >= 0) begin
      spare_row[spare][column_of(address)] = data;
      return;
    end
    physical = decode(address);
    old = array.exists(physical) ? array[physical] : '0;
    new_word = data;
    for (int k = 0; k < num_faults; k++) begin
      if (faults[k].kind == FaultTransition && faults[k].address == physical) begin
        if (faults[k].rising && !old[faults[k].bit_index] && new_word[faults[k].bit_index])
          new_word[faults[k].bit_index] = 1'b0;
        if (!faults[k].rising && old[faults[k].bit_index] && !new_word[faults[k].bit_index])
          new_word[faults[k].bit_index] = 1'b1;
      end
    end
    new_word = apply_stuck(physical, new_word);
    array[physical] = new_word;

    for (int k = 0; k < num_faults; k++) begin
      if (faults[k].kind == FaultCoupling && faults[k].address == physical &&
          old[faults[k].bit_index] != new_word[faults[k].bit_index] &&
          new_word[faults[k].bit_index] == faults[k].rising) begin
        victim = array.exists(faults[k].victim) ? array[faults[k].victim] : '0;
        if (faults[k].inversion) victim[faults[k].victim_bit] = !victim[faults[k].victim_bit];
        else victim[faults[k].victim_bit] = faults[k].value;
        array[faults[k].victim] = apply_stuck(faults[k].victim, victim);
      end
    end
  endtask

  function automatic logic [63:0] read_word(input logic [15:0] address);
    int          spare;
    logic [15:0] physical;
    logic [63:0] word;

    spare = spare_of(address);
    if (spare >= 0) begin
      word = spare_row[spare][column_of(address)];
    end else begin
      physical = decode(address);
      word = apply_stuck(physical, array.exists(physical) ? array[physical] : '0);
    end
    if (col_en) word[col] = spare_col.exists(address) ? spare_col[address] : 1'b0;
    return word & width_mask();
  endfunction

  always @(posedge storage_clear) begin
    array.delete();
    spare_col.delete();
    spare_row = '{default: '{default: '0}};
  end

  // ==========================================================================
  // Test bus and read pipeline
  // ==========================================================================

  logic        selected;
  logic [63:0] pipe_data [ReadLatencyMax];
  logic        pipe_valid[ReadLatencyMax];

  assign selected = present && test_en && sel == 3'(Index);

  always @(posedge gclk or negedge pwr_on) begin
    if (!pwr_on) begin
      for (int k = 0; k < ReadLatencyMax; k++) pipe_valid[k] <= 1'b0;
    end else begin
      for (int k = 1; k < ReadLatencyMax; k++) begin
        pipe_data[k]  <= pipe_data[k-1];
        pipe_valid[k] <= pipe_valid[k-1];
      end
      pipe_valid[0] <= 1'b0;
      if (selected && we) begin
        write_word(addr, wdata);
        writes++;
      end
      if (selected && re) begin
        pipe_data[0]  <= read_word(addr);
        pipe_valid[0] <= 1'b1;
        reads++;
      end
    end
  end

  assign rdata       = pipe_data[geometry.latency-1];
  assign rdata_valid = pipe_valid[geometry.latency-1];

  // ==========================================================================
  // Repair register
  // ==========================================================================

  // A broken link feeds zero to the stage below it, a stuck stage keeps
  // its value. Both registers lose their content while the power is off.
  function automatic logic [RepairW-1:0] with_fault(input logic [RepairW-1:0] stages);
    if (chain_fault.kind == ChainStuck) stages[chain_fault.stage] = chain_fault.value;
    return stages;
  endfunction

  always @(posedge gclk or negedge pwr_on) begin
    logic [RepairW-1:0] next;

    if (!pwr_on) begin
      repair_shift_q  <= with_fault('0);
      repair_update_q <= '0;
    end else begin
      if (rep_shift && present) begin
        next = {rep_si, repair_shift_q[RepairW-1:1]};
        if (chain_fault.kind == ChainBroken) next[chain_fault.stage] = 1'b0;
        repair_shift_q <= with_fault(next);
      end else begin
        repair_shift_q <= with_fault(repair_shift_q);
      end
      if (rep_update && present) repair_update_q <= repair_shift_q;
    end
  end

  assign rep_so = repair_shift_q[0];

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Operations on this memory stay inside its geometry
  always @(posedge clk) begin
    if (check_enable && selected && (we || re)) begin
      if (32'(addr) >= geometry.words) begin
        errors++;
        $error("%m: %s of address %0d, memory has %0d words", we ? "write" : "read", addr,
               geometry.words);
      end
      if (we && (wdata & ~width_mask()) != 0) begin
        errors++;
        $error("%m: write data 0x%016h has bits above width %0d", wdata, geometry.width);
      end
    end
  end

  property p_no_op_on_absent;
    @(posedge clk) disable iff (!check_enable) test_en && (we || re) && sel == 3'(Index) |-> present;
  endproperty
  a_no_op_on_absent :
  assert property (p_no_op_on_absent)
  else $error("%m: operation on a memory index with no collar");

  // ==========================================================================
  // Test enable rules of the shared bus, checked once per domain
  // ==========================================================================

  if (Index == 0) begin : g_bus_checks
    logic [82:0] bus_value;
    logic [82:0] bus_last;
    logic        test_en_last;
    logic        bus_quiet;
    logic        si_last;
    logic        chain_quiet;
    logic [4:0]  pwr_history;
    logic        pwr_recent;

    // Quiet: no enable, and the other outputs hold or return to zero
    assign bus_value = {sel, addr, wdata};
    always @(posedge clk) begin
      bus_last     <= bus_value;
      test_en_last <= test_en;
      si_last      <= chain_si;
      pwr_history  <= {pwr_history[3:0], pwr_on};
    end

    // A power loss reaches the cluster reset five edges after the port
    assign pwr_recent = pwr_on || pwr_history != '0;
    assign bus_quiet = !test_en && !we && !re &&
        (bus_value == bus_last || bus_value == '0 || test_en_last);
    assign chain_quiet = !rep_shift && !rep_update && (chain_si == si_last || !chain_si);

    a_no_op_without_test_en :
    assert property (@(posedge clk) disable iff (!check_enable) (we || re) |-> test_en)
    else $error("%m: memory operation with test enable low");

    a_one_op :
    assert property (@(posedge clk) disable iff (!check_enable) !(we && re))
    else $error("%m: write and read enable high together");

    a_quiet_without_test_en :
    assert property (@(posedge clk) disable iff (!check_enable) !test_en |-> bus_quiet)
    else $error("%m: memory bus moved with test enable low");

    a_quiet_outside_memory :
    assert property (@(posedge clk) disable iff (!check_enable)
        !memory_allowed |-> bus_quiet && !test_en)
    else $error("%m: memory bus moved outside a MEMORY session");

    a_test_en_isolated :
    assert property (@(posedge clk) disable iff (!check_enable)
        test_en |-> iso_req && !rst_req && pwr_recent)
    else $error("%m: test enable high while the domain is not isolated or in a handshake");

    a_chain_quiet_outside_repair :
    assert property (@(posedge clk) disable iff (!check_enable) !repair_allowed |-> chain_quiet)
    else $error("%m: repair chain moved outside a REPAIR session");

    a_chain_isolated :
    assert property (@(posedge clk) disable iff (!check_enable)
        (rep_shift || rep_update) |-> iso_req && pwr_recent)
    else $error("%m: repair chain moved while the domain is not isolated");

    a_update_apart :
    assert property (@(posedge clk) disable iff (!check_enable) !(rep_shift && rep_update))
    else $error("%m: repair update during a shift");
  end

endmodule
