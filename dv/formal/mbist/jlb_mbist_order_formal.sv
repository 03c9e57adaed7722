// ============================================================================
// jlb_mbist_order_formal.sv
// Formal harness for the address order of March elements
// ============================================================================

module jlb_mbist_order_formal
  import jlb_pkg::*;
(
    input logic                            clk,
    input mem_setup_t                      setup,
    input logic       [   NumMemories-1:0] mem_enable,
    input logic       [NumBackgrounds-1:0] bg_enable,
    input logic       [      MemDataW-1:0] rdata
);

  // Small memories keep a whole run inside the depth of the proof: up to 4
  // words, up to 3 elements of up to 2 operations and one background give at
  // most 24 operations, a select cycle and up to 6 drain cycles.
  localparam int unsigned MaxWords = 4;

  logic                                rst_n;
  logic                                start_p;
  logic                                busy;
  logic                                done_p;
  logic            [  NumMemories-1:0] fail_flags;
  logic            [MemFailReadsW-1:0] fail_reads;
  logic                                fail_valid;
  mem_fail_entry_t                     fail_head;
  logic            [   FailIndexW-1:0] fail_head_index;
  logic            [   FailCountW-1:0] fail_count;
  logic                                fail_overflow;
  logic                                test_en;
  logic            [      MemIdxW-1:0] sel;
  logic            [     MemAddrW-1:0] addr;
  logic                                we;
  logic                                re;
  logic            [     MemDataW-1:0] wdata;

  jlb_mbist u_mbist (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ep_mbist_setup            (setup),
      .ep_mbist_mem_enable       (mem_enable),
      .ep_mbist_bg_enable        (bg_enable),
      .ep_mbist_clear_p          (1'b0),
      .ep_mbist_start_p          (start_p),
      .ep_mbist_abort            (1'b0),
      .mbist_ep_busy             (busy),
      .mbist_ep_done_p           (done_p),
      .mbist_ep_fail_flags       (fail_flags),
      .mbist_ep_fail_reads       (fail_reads),
      .mbist_ep_fail_valid       (fail_valid),
      .mbist_ep_fail_head        (fail_head),
      .mbist_ep_fail_head_index  (fail_head_index),
      .mbist_ep_fail_count       (fail_count),
      .mbist_ep_fail_overflow    (fail_overflow),
      .ep_mbist_fail_remove_p    (1'b0),
      .ep_mbist_fail_remove_index('0),
      .dom_mem_test_en           (test_en),
      .dom_mem_sel               (sel),
      .dom_mem_addr              (addr),
      .dom_mem_we                (we),
      .dom_mem_re                (re),
      .dom_mem_wdata             (wdata),
      .dom_mem_rdata             (rdata)
  );

  // ==========================================================================
  // Reset, one start and a fixed setup
  // ==========================================================================

  logic [1:0] age_q = '0;

  always_ff @(posedge clk) begin
    if (age_q != 2'd3) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign rst_n   = (age_q != 2'd0);
  assign start_p = (age_q == 2'd2);

  mem_setup_t                      setup_q;
  logic       [   NumMemories-1:0] mem_enable_q;
  logic       [NumBackgrounds-1:0] bg_enable_q;

  always_ff @(posedge clk) begin
    setup_q      <= setup;
    mem_enable_q <= mem_enable;
    bg_enable_q  <= bg_enable;
  end

  always_comb begin
    if (age_q != 2'd0) begin
      assume (setup == setup_q);
      assume (mem_enable == mem_enable_q);
      assume (bg_enable == bg_enable_q);
    end
    assume ((mem_enable != '0) && ((mem_enable & (mem_enable - 1'b1)) == '0));
    assume ((bg_enable != '0) && ((bg_enable & (bg_enable - 1'b1)) == '0));
    assume (setup.elem_count_m1 <= 3'd2);
    for (int e = 0; e < MaxElements; e++) begin
      assume (setup.elements[e].op_count_m1 <= 3'd1);
    end
    for (int m = 0; m < NumMemories; m++) begin
      assume (setup.mems[m].words_m1 < MemAddrW'(MaxWords));
    end
  end

  // ==========================================================================
  // Element walk seen at the bus
  // ==========================================================================

  logic [MemIdxW-1:0] memory;
  logic [MemAddrW-1:0] words_m1;
  march_elem_t element;
  logic [ElemIdxW-1:0] elem_q = '0;
  logic [MemAddrW-1:0] visit_q = '0;
  logic [OpIdxW-1:0] op_q = '0;
  logic [MaxWords-1:0] visited_q = '0;
  logic [MaxWords-1:0] visited_now;
  logic [MaxWords-1:0] all_words;
  logic [MemAddrW-1:0] expected_addr;
  logic [ElemIdxW:0] elements_done_q = '0;
  logic last_op;
  logic last_visit;

  assign memory        = MemIdxW'($clog2(mem_enable));
  assign words_m1      = setup.mems[memory].words_m1;
  assign element       = setup.elements[elem_q];
  assign expected_addr = element.down ? words_m1 - visit_q : visit_q;
  assign last_op       = (op_q == element.op_count_m1);
  assign last_visit    = (visit_q == words_m1);
  assign all_words     = MaxWords'((1 << (words_m1 + 1)) - 1);
  assign visited_now   = visited_q | MaxWords'(1 << expected_addr);

  always_ff @(posedge clk) begin
    if (we || re) begin
      if (!last_op) begin
        op_q <= op_q + 1'b1;
      end else if (!last_visit) begin
        op_q      <= '0;
        visit_q   <= visit_q + 1'b1;
        visited_q <= visited_now;
      end else begin
        op_q            <= '0;
        visit_q         <= '0;
        visited_q       <= '0;
        elem_q          <= (elem_q == setup.elem_count_m1) ? '0 : elem_q + 1'b1;
        elements_done_q <= elements_done_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (we || re) begin
      // Every operation falls on the address of its visit, in element order
      assert (test_en && sel == memory);
      assert (addr == expected_addr);
      assert (we == element.ops[op_q].write);
      // A word is visited once per element, and the element ends on all words
      if (op_q == '0) begin
        assert ((visited_q & MaxWords'(1 << expected_addr)) == '0);
      end
      if (last_op && last_visit) begin
        assert (visited_now == all_words);
      end
    end
    // The run ends only after every element has passed
    if (done_p) begin
      assert (elements_done_q == {1'b0, setup.elem_count_m1} + 1'b1);
      assert (op_q == '0 && visit_q == '0);
    end
  end

endmodule
