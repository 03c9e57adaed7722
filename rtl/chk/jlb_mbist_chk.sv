// ============================================================================
// jlb_mbist_chk.sv
// Assertions for the March engine
// ============================================================================

module jlb_mbist_chk
  import jlb_pkg::*;
#(
    parameter int unsigned FailReadsW = MemFailReadsW
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ep_mbist_start_p,
    input logic                                 ep_mbist_abort,
    input logic                                 ep_mbist_clear_p,
    input mem_setup_t                           ep_mbist_setup,
    input logic            [NumBackgrounds-1:0] ep_mbist_bg_enable,
    input logic                                 mbist_ep_busy,
    input logic                                 mbist_ep_done_p,
    input logic                                 dom_mem_test_en,
    input logic            [       MemIdxW-1:0] dom_mem_sel,
    input logic            [      MemAddrW-1:0] dom_mem_addr,
    input logic                                 dom_mem_we,
    input logic                                 dom_mem_re,
    input logic            [      MemDataW-1:0] dom_mem_wdata,
    input logic            [      MemDataW-1:0] width_mask_q,
    input logic            [               2:0] state_q,
    input logic                                 in_ops,
    input logic                                 issue,
    input march_op_t                            op,
    input logic                                 element_down,
    input logic            [      ElemIdxW-1:0] elem_q,
    input logic            [        OpIdxW-1:0] op_q,
    input logic            [      MemAddrW-1:0] addr_q,
    input logic            [      MemAddrW-1:0] words_cur_q,
    input logic                                 element_load,
    input logic                                 addr_step,
    input logic                                 elem_step,
    input logic                                 bg_step,
    input logic                                 mem_end,
    input logic            [        BgIdxW-1:0] bg_q,
    input logic            [      ReadLatW-1:0] lat_cur_q,
    input logic                                 fail_read,
    input logic                                 fail_push,
    input logic                                 fail_full,
    input logic                                 fail_overflow,
    input mem_fail_entry_t                      push_entry,
    input logic            [    FailReadsW-1:0] fail_reads,
    input logic            [    FailCountW-1:0] fail_count,
    input logic                                 fail_valid,
    input logic                                 ep_mbist_fail_remove_p
);

  localparam logic [2:0] StSelect = 3'd1;
  localparam logic [2:0] StOps = 3'd2;
  localparam logic [2:0] StDrain = 3'd3;
  localparam logic [2:0] StFinish = 3'd4;
  localparam logic [FailReadsW-1:0] ReadsMax = '1;

  logic in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Setup held through a run
  // ==========================================================================

  // The engine keeps no copy of the setup, so the endpoint must hold it
  a_setup_held :
  assert property (@(posedge clk) disable iff (in_reset_q) mbist_ep_busy |-> $stable(
      ep_mbist_setup
  ) && $stable(
      ep_mbist_bg_enable
  ))
  else $error("jlb_mbist: setup block or background enable changed during a run");

  // ==========================================================================
  // Memory bus
  // ==========================================================================

  a_one_enable :
  assert property (@(posedge clk) disable iff (in_reset_q) !(dom_mem_we && dom_mem_re))
  else $error("jlb_mbist: write and read enable together");

  a_quiet_without_test_en :
  assert property (@(posedge clk) disable iff (in_reset_q) !dom_mem_test_en |->
    (dom_mem_sel == '0) && (dom_mem_addr == '0) && !dom_mem_we && !dom_mem_re &&
    (dom_mem_wdata == '0))
  else $error("jlb_mbist: memory output not zero while test enable is low");

  a_test_en_while_busy :
  assert property (@(posedge clk) disable iff (in_reset_q) dom_mem_test_en |-> mbist_ep_busy)
  else $error("jlb_mbist: test enable while not busy");

  a_wdata_within_width :
  assert property (@(posedge clk) disable iff (in_reset_q) (dom_mem_wdata & ~width_mask_q) == '0)
  else $error("jlb_mbist: write data above the memory width");

  a_abort_stops :
  assert property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort |=>
    !dom_mem_test_en && !dom_mem_we && !dom_mem_re && !mbist_ep_busy && !mbist_ep_done_p)
  else $error("jlb_mbist: bus or busy active after abort");

  a_done_as_test_en_falls :
  assert property (@(posedge clk) disable iff (in_reset_q)
    mbist_ep_done_p |-> !dom_mem_test_en && $past(
      mbist_ep_busy
  ) && !$past(
      ep_mbist_abort
  ))
  else $error("jlb_mbist: done outside the end of a run");

  a_fall_gives_done :
  assert property (@(posedge clk) disable iff (in_reset_q) $fell(
      dom_mem_test_en
  ) && !$past(
      ep_mbist_abort
  ) |-> mbist_ep_done_p)
  else $error("jlb_mbist: run ended without done");

  // ==========================================================================
  // Address order within an element
  // ==========================================================================

  // Together these make every element visit each address once, in its order
  a_element_first_address :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_mbist_abort)
    element_load |=> addr_q == (element_down ? words_cur_q : '0))
  else $error("jlb_mbist: element does not start at its first address");

  a_address_step :
  assert property (@(posedge clk) disable iff (in_reset_q || ep_mbist_abort) addr_step |=>
    addr_q == (element_down ? $past(
      addr_q
  ) - 1'b1 : $past(
      addr_q
  ) + 1'b1))
  else $error("jlb_mbist: address step out of order");

  a_element_last_address :
  assert property (@(posedge clk) disable iff (in_reset_q)
    elem_step || bg_step || mem_end |-> addr_q == (element_down ? '0 : words_cur_q))
  else $error("jlb_mbist: element left before its last address");

  a_address_in_range :
  assert property (@(posedge clk) disable iff (in_reset_q) in_ops |-> addr_q <= words_cur_q)
  else $error("jlb_mbist: address beyond the word count");

  a_operation_in_range :
  assert property (@(posedge clk) disable iff (in_reset_q) in_ops |-> op_q < OpIdxW'(MaxElemOps))
  else $error("jlb_mbist: operation index beyond six");

  // ==========================================================================
  // Fail count and fail log
  // ==========================================================================

  a_reads_saturate :
  assert property (@(posedge clk) disable iff (in_reset_q)
    (fail_reads == ReadsMax) && !ep_mbist_clear_p |=> fail_reads == ReadsMax)
  else $error("jlb_mbist: failing read count left its maximum");

  a_reads_count :
  assert property (@(posedge clk) disable iff (in_reset_q)
    fail_read && (fail_reads != ReadsMax) && !ep_mbist_clear_p |=>
    fail_reads == $past(
      fail_reads
  ) + 1'b1)
  else $error("jlb_mbist: failing read not counted");

  a_reads_hold :
  assert property (@(posedge clk) disable iff (in_reset_q)
    !fail_read && !ep_mbist_clear_p |=> $stable(
      fail_reads
  ))
  else $error("jlb_mbist: failing read count changed without a failing read");

  a_push_not_full :
  assert property (@(posedge clk) disable iff (in_reset_q) fail_push |-> !fail_full)
  else $error("jlb_mbist: fail log pushed while full");

  a_overflow_from_full :
  assert property (@(posedge clk) disable iff (in_reset_q) $rose(
      fail_overflow
  ) |-> $past(
      fail_read && fail_full
  ))
  else $error("jlb_mbist: overflow without a failing read finding the log full");

  a_no_push_after_overflow :
  assert property (@(posedge clk) disable iff (in_reset_q) fail_overflow |-> !fail_push)
  else $error("jlb_mbist: fail log pushed after overflow");

  a_log_count_bound :
  assert property (@(posedge clk) disable iff (in_reset_q)
    fail_count <= FailCountW'(MemFailFifoDepth))
  else $error("jlb_mbist: fail log count above depth");

  a_head_valid :
  assert property (@(posedge clk) disable iff (in_reset_q) fail_valid == (fail_count != '0))
  else $error("jlb_mbist: head valid differs from the count");

  a_no_log_after_abort :
  assert property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort |-> !fail_read)
  else $error("jlb_mbist: failing read logged in an abort cycle");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_element_up :
  cover property (@(posedge clk) disable iff (in_reset_q) addr_step && !element_down);
  c_element_down :
  cover property (@(posedge clk) disable iff (in_reset_q) addr_step && element_down);
  c_element_eighth :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (elem_q == ElemIdxW'(7)));
  c_operation_sixth :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (op_q == OpIdxW'(5)));
  c_op_read_0 :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && !op.write && !op.invert);
  c_op_read_1 :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && !op.write && op.invert);
  c_op_write_0 :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && op.write && !op.invert);
  c_op_write_1 :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && op.write && op.invert);
  c_bg_solid :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (bg_q == BG_SOLID));
  c_bg_checker :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (bg_q == BG_CHECKER));
  c_bg_row_stripe :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (bg_q == BG_ROW_STRIPE));
  c_bg_col_stripe :
  cover property (@(posedge clk) disable iff (in_reset_q) issue && (bg_q == BG_COL_STRIPE));
  c_latency_1 :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_mem_re && (lat_cur_q == 2'd0));
  c_latency_2 :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_mem_re && (lat_cur_q == 2'd1));
  c_latency_3 :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_mem_re && (lat_cur_q == 2'd2));
  c_latency_4 :
  cover property (@(posedge clk) disable iff (in_reset_q) dom_mem_re && (lat_cur_q == 2'd3));
  c_fail_memory :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_push && (push_entry.memory != '0));
  c_fail_background :
  cover property (@(posedge clk) disable iff (in_reset_q)
    fail_push && (push_entry.background != BG_SOLID));
  c_fail_element :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_push && (push_entry.element != '0));
  c_fail_operation :
  cover property (@(posedge clk) disable iff (in_reset_q)
    fail_push && (push_entry.operation != '0));
  c_fail_address :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_push && (push_entry.address != '0));
  c_fail_upper_bits :
  cover property (@(posedge clk) disable iff (in_reset_q)
    fail_push && (push_entry.fail_bits[MemDataW-1:MemDataW/2] != '0));
  c_fail_log_full :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_full);
  c_fail_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_read && fail_full && !fail_overflow);
  c_fail_after_overflow :
  cover property (@(posedge clk) disable iff (in_reset_q) fail_read && fail_overflow);
  c_fail_remove :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_fail_remove_p && fail_valid);
  c_push_meets_remove :
  cover property (@(posedge clk) disable iff (in_reset_q)
    fail_push && ep_mbist_fail_remove_p && fail_valid);
  c_full_read_meets_remove :
  cover property (@(posedge clk) disable iff (in_reset_q)
    fail_read && fail_full && !fail_overflow && ep_mbist_fail_remove_p && fail_valid);
  c_abort_select :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort && (state_q == StSelect));
  c_abort_ops :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort && (state_q == StOps));
  c_abort_drain :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort && (state_q == StDrain));
  c_abort_finish :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort && (state_q == StFinish));
  c_abort_read_in_flight :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_abort && dom_mem_re);
  c_start :
  cover property (@(posedge clk) disable iff (in_reset_q) ep_mbist_start_p && !ep_mbist_abort);

endmodule

bind jlb_mbist jlb_mbist_chk #(
    .FailReadsW(FailReadsW)
) u_jlb_mbist_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ep_mbist_start_p      (ep_mbist_start_p),
    .ep_mbist_abort        (ep_mbist_abort),
    .ep_mbist_clear_p      (ep_mbist_clear_p),
    .ep_mbist_setup        (ep_mbist_setup),
    .ep_mbist_bg_enable    (ep_mbist_bg_enable),
    .mbist_ep_busy         (mbist_ep_busy),
    .mbist_ep_done_p       (mbist_ep_done_p),
    .dom_mem_test_en       (dom_mem_test_en),
    .dom_mem_sel           (dom_mem_sel),
    .dom_mem_addr          (dom_mem_addr),
    .dom_mem_we            (dom_mem_we),
    .dom_mem_re            (dom_mem_re),
    .dom_mem_wdata         (dom_mem_wdata),
    .width_mask_q          (width_mask_q),
    .state_q               (state_q),
    .in_ops                (in_ops),
    .issue                 (issue),
    .op                    (op),
    .element_down          (element_q.down),
    .elem_q                (elem_q),
    .op_q                  (op_q),
    .addr_q                (addr_q),
    .words_cur_q           (words_cur_q),
    .element_load          (element_load),
    .addr_step             (addr_step),
    .elem_step             (elem_step),
    .bg_step               (bg_step),
    .mem_end               (mem_end),
    .bg_q                  (bg_q),
    .lat_cur_q             (lat_cur_q),
    .fail_read             (u_log.fail_read),
    .fail_push             (u_log.fail_push),
    .fail_full             (u_log.fail_full),
    .fail_overflow         (mbist_ep_fail_overflow),
    .push_entry            (u_log.compare_entry_q),
    .fail_reads            (mbist_ep_fail_reads),
    .fail_count            (mbist_ep_fail_count),
    .fail_valid            (mbist_ep_fail_valid),
    .ep_mbist_fail_remove_p(ep_mbist_fail_remove_p)
);
