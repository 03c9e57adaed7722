// =============================================================================
// tb_ring_group_proof.sv
// Group delivery proof harness run in the simulator
// =============================================================================

module tb_ring_group_proof;

  localparam int Cycles = 3000;
  localparam int StopCycle = 1500;  // corruption ends here, everything applied by the end

  logic            clk;
  logic [2:0]      corrupt;
  logic [2:0][4:0] corrupt_bit;
  logic            corrupt_stop;
  int              rate;
  int              errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  jlb_snet_ring_group_formal #(
      .Writes       (7),
      .GroupWindow  (3),
      .CleanRing    (1'b0),
      .CompleteCycle(255)
  ) u_noisy (
      .clk         (clk),
      .corrupt     (corrupt),
      .corrupt_bit (corrupt_bit),
      .corrupt_stop(corrupt_stop)
  );

  jlb_snet_ring_group_formal #(
      .CleanRing    (1'b1),
      .CompleteCycle(42)
  ) u_clean (
      .clk         (clk),
      .corrupt     (corrupt),
      .corrupt_bit (corrupt_bit),
      .corrupt_stop(corrupt_stop)
  );

  initial begin
    if (!$value$plusargs("rate=%d", rate)) rate = 10;
    corrupt = '0;
    corrupt_bit = '0;
    corrupt_stop = 1'b0;
    errors = 0;
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      for (int l = 0; l < 3; l++) begin
        corrupt[l] = ($urandom_range(99, 0) < rate);
        corrupt_bit[l] = 5'($urandom);
      end
      corrupt_stop = (c >= StopCycle);
    end
    for (int p = 0; p < 2; p++) begin
      if (u_noisy.applied_next_q[p] != 3'd7) begin
        $display("ERROR member %0d applied %0d of 7 group writes", p, u_noisy.applied_next_q[p]);
        errors++;
      end
      if (u_clean.applied_next_q[p] != 3'd3) begin
        $display("ERROR clean ring: member %0d applied %0d of 3", p, u_clean.applied_next_q[p]);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
