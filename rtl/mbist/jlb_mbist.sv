// ============================================================================
// jlb_mbist.sv
// March engine for the memories of one domain
// ============================================================================

module jlb_mbist
  import jlb_pkg::*;
#(
    parameter int unsigned FailReadsW = MemFailReadsW
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mem_setup_t                           ep_mbist_setup,
    input  logic            [   NumMemories-1:0] ep_mbist_mem_enable,
    input  logic            [NumBackgrounds-1:0] ep_mbist_bg_enable,
    input  logic                                 ep_mbist_clear_p,
    input  logic                                 ep_mbist_start_p,
    input  logic                                 ep_mbist_abort,
    output logic                                 mbist_ep_busy,
    output logic                                 mbist_ep_done_p,
    output logic            [   NumMemories-1:0] mbist_ep_fail_flags,
    output logic            [    FailReadsW-1:0] mbist_ep_fail_reads,
    output logic                                 mbist_ep_fail_valid,
    output mem_fail_entry_t                      mbist_ep_fail_head,
    output logic            [    FailIndexW-1:0] mbist_ep_fail_head_index,
    output logic            [    FailCountW-1:0] mbist_ep_fail_count,
    output logic                                 mbist_ep_fail_overflow,
    input  logic                                 ep_mbist_fail_remove_p,
    input  logic            [    FailIndexW-1:0] ep_mbist_fail_remove_index,
    output logic                                 dom_mem_test_en,
    output logic            [       MemIdxW-1:0] dom_mem_sel,
    output logic            [      MemAddrW-1:0] dom_mem_addr,
    output logic                                 dom_mem_we,
    output logic                                 dom_mem_re,
    output logic            [      MemDataW-1:0] dom_mem_wdata,
    input  logic            [      MemDataW-1:0] dom_mem_rdata
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SELECT = 3'd1,
    ST_OPS    = 3'd2,
    ST_DRAIN  = 3'd3,
    ST_FINISH = 3'd4
  } state_e;

  // The expected word is rebuilt at the compare from its background, the
  // inversion and the row and column bits of its address
  typedef struct packed {
    background_e         background;
    logic                invert;
    logic                row_bit;
    logic                col_bit;
    logic [ElemIdxW-1:0] element;
    logic [OpIdxW-1:0]   operation;
    logic [MemAddrW-1:0] address;
  } read_slot_t;

  localparam int unsigned NumSlots = ReadLatMax + 2;
  localparam int unsigned DrainW = 3;
  localparam logic [MemDataW-1:0] OddBits = {(MemDataW / 2) {2'b10}};

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [NumMemories-1:0] lowest_memory(input logic [NumMemories-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [MemIdxW-1:0] encode_memory(input logic [NumMemories-1:0] onehot);
    logic [MemIdxW-1:0] index;
    index = '0;
    for (int i = 0; i < NumMemories; i++) begin
      if (onehot[i]) begin
        index = index | MemIdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [NumBackgrounds-1:0] lowest_background(
      input logic [NumBackgrounds-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic background_e encode_background(input logic [NumBackgrounds-1:0] onehot);
    logic [BgIdxW-1:0] index;
    index = '0;
    for (int i = 0; i < NumBackgrounds; i++) begin
      if (onehot[i]) begin
        index = index | BgIdxW'(i);
      end
    end
    return background_e'(index);
  endfunction

  function automatic logic is_last_op(input logic [2:0] op_count_m1, input logic [OpIdxW-1:0] op);
    return (op == op_count_m1) || (op == OpIdxW'(MaxElemOps - 1));
  endfunction

  function automatic march_op_t pick_op(input march_op_t [MaxElemOps-1:0] ops,
                                        input logic [OpIdxW-1:0] op);
    march_op_t picked;
    case (op)
      3'd0:    picked = ops[0];
      3'd1:    picked = ops[1];
      3'd2:    picked = ops[2];
      3'd3:    picked = ops[3];
      3'd4:    picked = ops[4];
      default: picked = ops[5];
    endcase
    return picked;
  endfunction

  // Word of one background and address, before the width mask
  function automatic logic [MemDataW-1:0] pattern_word(
      input background_e background, input logic row_bit, input logic col_bit, input logic invert);
    logic base_bit;
    logic odd_flip;
    unique case (background)
      BG_CHECKER: begin
        base_bit = row_bit ^ col_bit;
        odd_flip = 1'b1;
      end
      BG_ROW_STRIPE: begin
        base_bit = row_bit;
        odd_flip = 1'b0;
      end
      BG_COL_STRIPE: begin
        base_bit = col_bit;
        odd_flip = 1'b1;
      end
      default: begin
        base_bit = 1'b0;
        odd_flip = 1'b0;
      end
    endcase
    return {MemDataW{base_bit ^ invert}} ^ (odd_flip ? OddBits : '0);
  endfunction

  // ==========================================================================
  // Address and operation generator
  // ==========================================================================

  // The generator runs one cycle ahead of the bus: its state in one cycle is
  // what the bus shows in the next.
  //
  // The setup block and the enables are read from the endpoint registers
  // with no copy. The endpoint refuses setup writes and STARTs while a
  // session is active, and the session stays active until this engine is
  // idle again, so they hold still through a run.
  state_e                           state_q;
  logic                             idle;
  logic        [   NumMemories-1:0] mem_left_q;
  logic        [NumBackgrounds-1:0] bg_left_q;
  logic        [       MemIdxW-1:0] mem_q;
  background_e                      bg_q;
  logic        [      ElemIdxW-1:0] elem_q;
  logic        [        OpIdxW-1:0] op_q;
  logic        [      MemAddrW-1:0] addr_q;
  logic                             op_last_q;
  logic                             addr_last_q;
  logic                             elem_last_q;
  march_elem_t                      element_q;
  logic        [      MemAddrW-1:0] words_cur_q;
  logic        [      ColBitsW-1:0] col_bits_cur_q;
  logic        [      ReadLatW-1:0] lat_cur_q;
  logic        [      MemDataW-1:0] width_mask_q;
  logic        [        DrainW-1:0] drain_q;
  logic                             busy_q;
  logic                             done_q;

  assign idle = (state_q == ST_IDLE);

  // Memory and background picks
  logic        [   NumMemories-1:0] mem_pick_onehot;
  logic        [       MemIdxW-1:0] mem_pick;
  mem_cfg_t                         geom_pick;
  logic        [NumBackgrounds-1:0] bg_pick_onehot;
  logic        [NumBackgrounds-1:0] bg_source;
  logic        [NumBackgrounds-1:0] bg_left_next;
  background_e                      bg_pick;

  assign mem_pick_onehot = lowest_memory(mem_left_q);
  assign mem_pick        = encode_memory(mem_pick_onehot);
  assign geom_pick       = ep_mbist_setup.mems[mem_pick];

  assign bg_source       = (state_q == ST_SELECT) ? ep_mbist_bg_enable : bg_left_q;
  assign bg_pick_onehot  = lowest_background(bg_source);
  assign bg_pick         = encode_background(bg_pick_onehot);
  assign bg_left_next    = bg_source & ~bg_pick_onehot;

  /* verilator lint_off UNUSEDSIGNAL */  // reserved setup words and fields
  logic unused_setup;
  assign unused_setup = ^{ep_mbist_setup.reserved1, ep_mbist_setup.reserved0,
                          geom_pick.reserved2, geom_pick.reserved1, geom_pick.reserved0};
  /* verilator lint_on UNUSEDSIGNAL */

  // Step of the current cycle
  logic start;
  logic op_step;
  logic addr_step;
  logic elem_step;
  logic bg_step;
  logic mem_end;
  logic in_ops;
  logic drain_end;
  logic last_addr_elem;

  assign start          = idle && ep_mbist_start_p;
  assign in_ops         = (state_q == ST_OPS);
  assign last_addr_elem = op_last_q && addr_last_q && elem_last_q;
  assign op_step        = in_ops && !op_last_q;
  assign addr_step      = in_ops && op_last_q && !addr_last_q;
  assign elem_step      = in_ops && op_last_q && addr_last_q && !elem_last_q;
  assign bg_step        = in_ops && last_addr_elem && (bg_left_q != '0);
  assign mem_end        = in_ops && last_addr_elem && (bg_left_q == '0);
  assign drain_end      = (state_q == ST_DRAIN) && (drain_q == '0);

  // Element entered by a select, an element step or a background step
  logic        [ElemIdxW-1:0] elem_next;
  march_elem_t                element_next;
  logic        [MemAddrW-1:0] words_next;
  logic                       element_load;

  assign element_load = (state_q == ST_SELECT) || elem_step || bg_step;
  assign elem_next    = elem_step ? elem_q + 1'b1 : '0;
  assign element_next = ep_mbist_setup.elements[elem_next];
  assign words_next   = (state_q == ST_SELECT) ? geom_pick.words_m1 : words_cur_q;

  // Next address within the element
  logic [MemAddrW-1:0] addr_next;
  logic [MemAddrW-1:0] addr_end;

  assign addr_next = element_q.down ? addr_q - 1'b1 : addr_q + 1'b1;
  assign addr_end  = element_q.down ? '0 : words_cur_q;

  // ==========================================================================
  // Generator state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      drain_q <= '0;
    end else if (ep_mbist_abort) begin
      state_q <= ST_IDLE;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (ep_mbist_start_p) begin
            state_q <= ST_SELECT;
          end
        end
        ST_SELECT: begin
          // Enables of zero are refused by the endpoint, and give a run
          // with no operation here.
          if (mem_left_q == '0) begin
            state_q <= ST_FINISH;
          end else if (ep_mbist_bg_enable == '0) begin
            state_q <= ST_DRAIN;
            drain_q <= DrainW'(geom_pick.read_latency_m1) + DrainW'(2);
          end else begin
            state_q <= ST_OPS;
          end
        end
        ST_OPS: begin
          if (mem_end) begin
            state_q <= ST_DRAIN;
            drain_q <= DrainW'(lat_cur_q) + DrainW'(2);
          end
        end
        ST_DRAIN: begin
          if (drain_end) begin
            state_q <= (mem_left_q != '0) ? ST_SELECT : ST_FINISH;
          end else begin
            drain_q <= drain_q - 1'b1;
          end
        end
        ST_FINISH: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Memory and background order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_left_q     <= '0;
      bg_left_q      <= '0;
      mem_q          <= '0;
      bg_q           <= BG_SOLID;
      words_cur_q    <= '0;
      col_bits_cur_q <= '0;
      lat_cur_q      <= '0;
      width_mask_q   <= '0;
    end else if (idle) begin
      mem_left_q <= ep_mbist_mem_enable;
    end else if (state_q == ST_SELECT) begin
      mem_left_q     <= mem_left_q & ~mem_pick_onehot;
      bg_left_q      <= bg_left_next;
      mem_q          <= mem_pick;
      bg_q           <= bg_pick;
      words_cur_q    <= geom_pick.words_m1;
      col_bits_cur_q <= geom_pick.col_bits;
      lat_cur_q      <= geom_pick.read_latency_m1;
      width_mask_q   <= {MemDataW{1'b1}} >> (~geom_pick.width_m1);
    end else if (bg_step) begin
      bg_left_q <= bg_left_next;
      bg_q      <= bg_pick;
    end
  end

  // Element, address and operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_q      <= '0;
      element_q   <= '0;
      elem_last_q <= 1'b0;
      addr_q      <= '0;
      addr_last_q <= 1'b0;
      op_q        <= '0;
      op_last_q   <= 1'b0;
    end else if (element_load) begin
      elem_q      <= elem_next;
      element_q   <= element_next;
      elem_last_q <= (elem_next == ep_mbist_setup.elem_count_m1);
      addr_q      <= element_next.down ? words_next : '0;
      addr_last_q <= (words_next == '0);
      op_q        <= '0;
      op_last_q   <= is_last_op(element_next.op_count_m1, '0);
    end else if (addr_step) begin
      addr_q      <= addr_next;
      addr_last_q <= (addr_next == addr_end);
      op_q        <= '0;
      op_last_q   <= is_last_op(element_q.op_count_m1, '0);
    end else if (op_step) begin
      op_q      <= op_q + 1'b1;
      op_last_q <= is_last_op(element_q.op_count_m1, op_q + 1'b1);
    end
  end

  // Busy from the start to the cycle before test enable falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (ep_mbist_abort) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      busy_q <= start || (!idle && (state_q != ST_FINISH));
      done_q <= (state_q == ST_FINISH);
    end
  end

  // ==========================================================================
  // Background word
  // ==========================================================================

  march_op_t                op;
  logic                     issue;
  logic                     row_bit;
  logic                     col_bit;
  logic      [MemDataW-1:0] word;

  assign op      = pick_op(element_q.ops, op_q);
  assign issue   = in_ops;
  assign row_bit = addr_q[4'(col_bits_cur_q)];
  assign col_bit = (col_bits_cur_q != '0) && addr_q[0];
  assign word    = pattern_word(bg_q, row_bit, col_bit, op.invert) & width_mask_q;

  // ==========================================================================
  // Memory bus
  // ==========================================================================

  logic                test_en_q;
  logic [ MemIdxW-1:0] sel_q;
  logic [MemAddrW-1:0] bus_addr_q;
  logic                we_q;
  logic                re_q;
  logic [MemDataW-1:0] wdata_q;
  logic                test_en_next;

  assign test_en_next = (state_q == ST_OPS) || (state_q == ST_DRAIN) ||
      ((state_q == ST_SELECT) && (mem_left_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_en_q  <= 1'b0;
      sel_q      <= '0;
      bus_addr_q <= '0;
      we_q       <= 1'b0;
      re_q       <= 1'b0;
      wdata_q    <= '0;
    end else if (ep_mbist_abort) begin
      test_en_q  <= 1'b0;
      sel_q      <= '0;
      bus_addr_q <= '0;
      we_q       <= 1'b0;
      re_q       <= 1'b0;
      wdata_q    <= '0;
    end else if (!idle) begin
      test_en_q <= test_en_next;
      if (state_q == ST_SELECT) begin
        sel_q <= mem_pick;
      end else if (!test_en_next) begin
        sel_q <= '0;
      end
      bus_addr_q <= issue ? addr_q : '0;
      we_q       <= issue && op.write;
      re_q       <= issue && !op.write;
      wdata_q    <= (issue && op.write) ? word : '0;
    end
  end

  assign dom_mem_test_en = test_en_q;
  assign dom_mem_sel     = sel_q;
  assign dom_mem_addr    = bus_addr_q;
  assign dom_mem_we      = we_q;
  assign dom_mem_re      = re_q;
  assign dom_mem_wdata   = wdata_q;

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // A read enters the slot from which it reaches the last slot together with
  // its registered read data, so the compare needs no latency mux.
  logic       [NumSlots-1:0] slot_valid_q;
  read_slot_t                slot_q       [NumSlots];
  read_slot_t                read_new;
  logic                      read_issue;
  logic       [ReadLatW-1:0] insert_slot;
  logic       [MemDataW-1:0] rdata_q;

  assign insert_slot = ReadLatW'(ReadLatMax - 1) - lat_cur_q;
  assign read_issue  = issue && !op.write;

  always_comb begin
    read_new.background = bg_q;
    read_new.invert     = op.invert;
    read_new.row_bit    = row_bit;
    read_new.col_bit    = col_bit;
    read_new.element    = elem_q;
    read_new.operation  = op_q;
    read_new.address    = addr_q;
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    logic       insert;
    logic       below_valid;
    read_slot_t below;

    if (s == 0) begin : gen_first
      assign below_valid = 1'b0;
      assign below       = '0;
    end else begin : gen_next
      assign below_valid = slot_valid_q[s-1];
      assign below       = slot_q[s-1];
    end

    if (s < ReadLatMax) begin : gen_insert
      assign insert = read_issue && (insert_slot == ReadLatW'(s));
    end else begin : gen_no_insert
      assign insert = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (ep_mbist_abort) begin
        slot_valid_q[s] <= 1'b0;
      end else begin
        slot_valid_q[s] <= insert || below_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (insert) begin
        slot_q[s] <= read_new;
      end else if (below_valid) begin
        slot_q[s] <= below;
      end
    end
  end

  // Read data is registered in the cycle its read is due
  always_ff @(posedge clk) begin
    if (slot_valid_q[NumSlots-2]) begin
      rdata_q <= dom_mem_rdata;
    end
  end

  // ==========================================================================
  // Compare and fail log
  // ==========================================================================

  // The drain keeps mem_q and width_mask_q on the memory of the slots until
  // their last compare. Bits above the width are masked in the log.
  mem_fail_entry_t                read_tag;
  read_slot_t                     compare_slot;
  logic            [MemDataW-1:0] compare_expected;

  assign compare_slot = slot_q[NumSlots-1];
  assign compare_expected = pattern_word(
      compare_slot.background, compare_slot.row_bit, compare_slot.col_bit, compare_slot.invert
  );

  always_comb begin
    read_tag            = '0;
    read_tag.memory     = mem_q;
    read_tag.background = compare_slot.background;
    read_tag.element    = compare_slot.element;
    read_tag.operation  = compare_slot.operation;
    read_tag.address    = compare_slot.address;
  end

  jlb_mbist_log #(
      .FailReadsW(FailReadsW)
  ) u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_p          (ep_mbist_clear_p),
      .abort            (ep_mbist_abort),
      .read_valid       (slot_valid_q[NumSlots-1]),
      .read_tag         (read_tag),
      .read_expected    (compare_expected),
      .read_data        (rdata_q),
      .width_mask       (width_mask_q),
      .fail_flags       (mbist_ep_fail_flags),
      .fail_reads       (mbist_ep_fail_reads),
      .fail_overflow    (mbist_ep_fail_overflow),
      .fail_remove_p    (ep_mbist_fail_remove_p),
      .fail_remove_index(ep_mbist_fail_remove_index),
      .fail_valid       (mbist_ep_fail_valid),
      .fail_head        (mbist_ep_fail_head),
      .fail_head_index  (mbist_ep_fail_head_index),
      .fail_count       (mbist_ep_fail_count)
  );

  assign mbist_ep_busy   = busy_q;
  assign mbist_ep_done_p = done_q;

endmodule
