// ============================================================================
// jlb_tb_inrun_monitor.sv
// Isolation and untested-domain assertions of in-run tests
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_inrun_monitor #(
    parameter int unsigned NumDomains = 4
) (
    input logic                              clk,
    input logic                              por_n,
    input logic                              check_enable,
    input logic                              pass_only,
    input logic        [    NumDomains-1:0]  tested,
    input logic        [    NumDomains-1:0]  dom_clk_en,
    input logic        [    NumDomains-1:0]  dom_iso_req,
    input logic        [    NumDomains-1:0]  dom_rst_req,
    input logic        [    NumDomains-1:0]  dom_iso_ack,
    input logic        [    NumDomains-1:0]  dom_rst_ack,
    input int unsigned                       traffic_errors[NumDomains],
    input longint                            traffic_words [NumDomains],
    input logic                              fc_event_valid,
    input logic        [               1:0]  fc_event_domain,
    input logic        [               2:0]  fc_event_verdict
);

  localparam logic [2:0] VerdictPass = 3'd1;
  localparam int unsigned FlowCycles = 8;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_REQUESTED,
    STEP_ACKNOWLEDGED,
    STEP_RELEASED,
    STEP_DONE
  } reset_step_e;

  int unsigned                  errors;
  reset_step_e                  reset_step       [NumDomains];
  logic        [NumDomains-1:0] reset_done;
  logic        [NumDomains-1:0] iso_req_q;
  logic        [NumDomains-1:0] rst_req_q;
  logic        [NumDomains-1:0] rst_ack_q;
  longint                       words_q          [NumDomains];
  int unsigned                  idle_cycles      [NumDomains];
  int unsigned                  untested_cycles  [NumDomains];

  // ==========================================================================
  // Reset handshake per isolation
  // ==========================================================================

  // Request up, acknowledge up, request down, acknowledge down, in that
  // order, between the rise of the isolation request and its fall. Traffic
  // counts the cycles since the last consumed word.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      for (int d = 0; d < NumDomains; d++) begin
        reset_step[d] <= STEP_IDLE;
        words_q[d] <= 0;
        idle_cycles[d] <= 0;
        untested_cycles[d] <= 0;
      end
      iso_req_q <= '0;
      rst_req_q <= '0;
      rst_ack_q <= '0;
    end else begin
      iso_req_q <= dom_iso_req;
      rst_req_q <= dom_rst_req;
      rst_ack_q <= dom_rst_ack;
      for (int d = 0; d < NumDomains; d++) begin
        words_q[d] <= traffic_words[d];
        idle_cycles[d] <= traffic_words[d] != words_q[d] ? 0 : idle_cycles[d] + 1;
        untested_cycles[d] <= check_enable && !tested[d] ? untested_cycles[d] + 1 : 0;
        if (dom_iso_req[d] && !iso_req_q[d]) reset_step[d] <= STEP_IDLE;
        else if (dom_rst_req[d] && !rst_req_q[d]) reset_step[d] <= STEP_REQUESTED;
        else if (reset_step[d] == STEP_REQUESTED && dom_rst_ack[d] && !rst_ack_q[d])
          reset_step[d] <= STEP_ACKNOWLEDGED;
        else if (reset_step[d] == STEP_ACKNOWLEDGED && !dom_rst_req[d] && rst_req_q[d])
          reset_step[d] <= STEP_RELEASED;
        else if (reset_step[d] == STEP_RELEASED && !dom_rst_ack[d] && rst_ack_q[d])
          reset_step[d] <= STEP_DONE;
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    assign reset_done[d] = reset_step[d] == STEP_DONE;

    // ========================================================================
    // Assertions
    // ========================================================================

    a_release_after_reset :
    assert property (@(posedge clk) disable iff (!por_n)
        check_enable && $fell(dom_iso_req[d]) |-> reset_done[d])
    else begin
      errors++;
      $error("%m: domain %0d isolation released before its reset handshake completed", d);
    end

    a_untested_clock :
    assert property (@(posedge clk) disable iff (!por_n)
        check_enable && !tested[d] |-> dom_clk_en[d] && !dom_iso_req[d])
    else begin
      errors++;
      $error("%m: untested domain %0d lost its clock enable or was isolated", d);
    end

    a_untested_traffic :
    assert property (@(posedge clk) disable iff (!por_n)
        check_enable && !tested[d] |-> traffic_errors[d] == 0)
    else begin
      errors++;
      $error("%m: traffic error on untested domain %0d", d);
    end

    a_untested_flow :
    assert property (@(posedge clk) disable iff (!por_n)
        check_enable && !tested[d] && untested_cycles[d] > FlowCycles
        |-> idle_cycles[d] < FlowCycles)
    else begin
      errors++;
      $error("%m: traffic of untested domain %0d stopped", d);
    end

    c_release_after_reset :
    cover property (@(posedge clk) disable iff (!por_n)
        check_enable && tested[d] && $fell(dom_iso_req[d]) && reset_done[d]);
  end

  a_pass_only :
  assert property (@(posedge clk) disable iff (!por_n)
      check_enable && pass_only && fc_event_valid
      |-> fc_event_verdict == VerdictPass && tested[fc_event_domain])
  else begin
    errors++;
    $error("%m: session of domain %0d reported %0d", fc_event_domain, fc_event_verdict);
  end

endmodule
