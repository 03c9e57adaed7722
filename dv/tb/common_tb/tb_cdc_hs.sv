// ============================================================================
// tb_cdc_hs.sv
// Unit testbench for the handshake clock crossing
// ============================================================================

`timescale 1ns / 1ps

module tb_cdc_hs;

  localparam int unsigned Width = 32;
  localparam int unsigned Transfers = 3000;
  localparam int unsigned ResetsPerSide = 12;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned SweepSteps = 32;
  localparam int unsigned RecoveryPeriods = 80;

  logic             src_clk;
  logic             src_rst_n;
  logic             src_valid;
  logic             src_ready;
  logic [Width-1:0] src_data;
  logic             src_drop_p;
  logic             dst_clk;
  logic             dst_rst_n;
  logic             dst_valid;
  logic             dst_ready;
  logic [Width-1:0] dst_data;

  jlb_cdc_hs #(
      .Width(Width)
  ) u_dut (
      .src_clk   (src_clk),
      .src_rst_n (src_rst_n),
      .src_valid (src_valid),
      .src_ready (src_ready),
      .src_data  (src_data),
      .src_drop_p(src_drop_p),
      .dst_clk   (dst_clk),
      .dst_rst_n (dst_rst_n),
      .dst_valid (dst_valid),
      .dst_ready (dst_ready),
      .dst_data  (dst_data)
  );

  // ==========================================================================
  // Clocks and watchdog
  // ==========================================================================

  int unsigned src_period_ps;
  int unsigned dst_period_ps;
  int unsigned src_cycles;
  int unsigned slow_period_ps;
  int unsigned sweep_window_ps;

  initial begin
    if (!$value$plusargs("src_ps=%d", src_period_ps)) src_period_ps = 2222;
    if (!$value$plusargs("dst_ps=%d", dst_period_ps)) dst_period_ps = 20000;
    src_clk = 1'b0;
    dst_clk = 1'b0;
  end

  initial begin
    #(1ps * 317);
    forever #(1ps * (src_period_ps / 2)) src_clk = !src_clk;
  end

  initial begin
    #(1ps * 1201);
    forever #(1ps * (dst_period_ps / 2)) dst_clk = !dst_clk;
  end

  always @(posedge src_clk) begin
    src_cycles <= src_cycles + 1;
    if (src_cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // Every transfer carries a unique, rising id. A transfer in flight ends
  // delivered, dropped with src_drop_p, or lost to a source reset.
  int unsigned errors;
  int unsigned next_id;
  int unsigned last_received;
  logic        any_received;
  logic        in_flight;
  int unsigned flight_id;
  logic        flight_delivered;
  logic        orphan_valid;
  int unsigned orphan_id;
  int unsigned delivered;
  int unsigned dropped;
  int unsigned lost_to_src_reset;
  int unsigned delivered_first_after_src_reset;
  int unsigned delivered_first_after_dst_reset;
  int unsigned dropped_first_after_dst_reset;
  int unsigned src_resets_in_flight;
  int unsigned dst_resets_in_flight;
  int unsigned sweep_before_delivery;
  int unsigned sweep_after_delivery;
  int unsigned first_after_src_id;
  int unsigned first_after_dst_id;
  logic        first_after_src_pending;
  logic        first_after_dst_pending;

  task automatic fail(input string reason);
    errors++;
    if (errors < 10) $display("%t error: %s", $realtime, reason);
  endtask

  // source side
  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      if (src_ready) fail("source ready in reset");
    end else begin
      if (src_drop_p) begin
        if (!in_flight) fail("drop reported with nothing in flight");
        dropped++;
        in_flight = 1'b0;
        // an offer taken before the source saw the far reset may be dropped
        if (first_after_dst_pending && flight_id == first_after_dst_id) begin
          first_after_dst_pending = 1'b0;
          dropped_first_after_dst_reset++;
        end
        if (first_after_src_pending && flight_id == first_after_src_id) begin
          first_after_src_pending = 1'b0;
        end
      end
      if (src_valid && src_ready) begin
        if (in_flight && !flight_delivered) begin
          fail($sformatf("id %0d completed at the source but never delivered", flight_id));
        end
        in_flight = 1'b1;
        flight_id = src_data;
        flight_delivered = 1'b0;
      end
    end
  end

  // destination side
  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      if (dst_valid) fail("destination valid in reset");
    end else if (dst_valid && dst_ready) begin
      if (dst_data >= next_id) fail($sformatf("id %0d received but never sent", dst_data));
      if (any_received && dst_data <= last_received) begin
        fail($sformatf("id %0d received after %0d (duplicate or reorder)", dst_data, last_received
             ));
      end
      if (orphan_valid && dst_data == orphan_id) begin
        orphan_valid = 1'b0;
      end else if (in_flight && dst_data == flight_id) begin
        flight_delivered = 1'b1;
      end else begin
        fail($sformatf("id %0d received but not in flight", dst_data));
      end
      any_received  = 1'b1;
      last_received = dst_data;
      delivered++;
      if (first_after_src_pending && dst_data == first_after_src_id) begin
        delivered_first_after_src_reset++;
        first_after_src_pending = 1'b0;
      end
      if (first_after_dst_pending && dst_data == first_after_dst_id) begin
        delivered_first_after_dst_reset++;
        first_after_dst_pending = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Source stimulus
  // ==========================================================================

  logic hold_valid;
  logic stop_source;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      hold_valid <= 1'b0;
    end else if (src_valid && src_ready) begin
      next_id <= next_id + 1;
      hold_valid <= 1'b0;
    end else if (!src_valid && !stop_source && $urandom_range(99) < 40) begin
      hold_valid <= 1'b1;
    end
  end

  logic src_first_offer;

  // Valid stays high until taken, data is the next id
  assign src_valid = hold_valid || src_first_offer;
  assign src_data  = next_id;

  always @(posedge dst_clk) begin
    dst_ready <= ($urandom_range(99) < 60);
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  task automatic pulse_src_reset();
    // asserted between edges, released on a falling edge
    #(1ps * $urandom_range(src_period_ps));
    if (in_flight && !flight_delivered) src_resets_in_flight++;
    src_rst_n = 1'b0;
    // the far side may still deliver it, at most once
    orphan_valid = in_flight && !flight_delivered;
    orphan_id = flight_id;
    if (orphan_valid) lost_to_src_reset++;
    in_flight = 1'b0;
    repeat ($urandom_range(6, 2)) @(negedge src_clk);
    src_rst_n = 1'b1;
    first_after_src_id = next_id;
    first_after_src_pending = 1'b1;
    src_first_offer = 1'b1;
    @(posedge src_clk);
    while (!(src_valid && src_ready)) @(posedge src_clk);
    #1ps;
    src_first_offer = 1'b0;
  endtask

  task automatic pulse_dst_reset();
    #(1ps * $urandom_range(dst_period_ps));
    if (in_flight && !flight_delivered) dst_resets_in_flight++;
    dst_rst_n = 1'b0;
    repeat ($urandom_range(6, 2)) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    // the destination's first cycle: a transfer is offered at once
    first_after_dst_id = next_id;
    first_after_dst_pending = 1'b1;
    src_first_offer = 1'b1;
    while (!(src_valid && src_ready)) @(posedge src_clk);
    #1ps;
    src_first_offer = 1'b0;
  endtask

  // Short pulse of either reset at a set delay after a fire, released
  // between edges. The first offer after it must be taken within
  // RecoveryPeriods periods of the slower clock.
  task automatic pulse_short(input bit dst_side, input int unsigned delay_ps,
                             input int unsigned length_ps);
    realtime released;

    #(1ps * delay_ps);
    if (in_flight && !flight_delivered) sweep_before_delivery++;
    else if (in_flight) sweep_after_delivery++;
    if (dst_side) begin
      if (in_flight && !flight_delivered) dst_resets_in_flight++;
      dst_rst_n = 1'b0;
    end else begin
      if (in_flight && !flight_delivered) src_resets_in_flight++;
      src_rst_n = 1'b0;
      orphan_valid = in_flight && !flight_delivered;
      orphan_id = flight_id;
      if (orphan_valid) lost_to_src_reset++;
      in_flight = 1'b0;
    end
    #(1ps * length_ps);
    if (dst_side) begin
      dst_rst_n = 1'b1;
      first_after_dst_id = next_id;
      first_after_dst_pending = 1'b1;
    end else begin
      src_rst_n = 1'b1;
      first_after_src_id = next_id;
      first_after_src_pending = 1'b1;
    end
    released = $realtime;
    src_first_offer = 1'b1;
    @(posedge src_clk);
    while (!(src_valid && src_ready) &&
           ($realtime - released < 1ps * RecoveryPeriods * slow_period_ps)) begin
      @(posedge src_clk);
    end
    if (!(src_valid && src_ready)) begin
      fail($sformatf("%s reset at %0d ps after a fire: no transfer taken after it",
                     dst_side ? "destination" : "source", delay_ps));
    end
    #1ps;
    src_first_offer = 1'b0;
  endtask

  // Wait until a transfer is in flight, then reset after a random delay
  task automatic wait_in_flight(input int unsigned delay_ps);
    do begin
      @(posedge src_clk);
      #1ps;
    end while (!(in_flight && !flight_delivered));
    #(1ps * $urandom_range(delay_ps));
  endtask

  initial begin
    errors = 0;
    delivered_first_after_dst_reset = 0;
    dropped_first_after_dst_reset = 0;
    delivered_first_after_src_reset = 0;
    sweep_before_delivery = 0;
    sweep_after_delivery = 0;
    next_id = 0;
    any_received = 1'b0;
    in_flight = 1'b0;
    flight_delivered = 1'b0;
    orphan_valid = 1'b0;
    src_cycles = 0;
    src_first_offer = 1'b0;
    stop_source = 1'b0;
    first_after_src_pending = 1'b0;
    first_after_dst_pending = 1'b0;
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    #(1ps * 3 * (src_period_ps + dst_period_ps));
    src_rst_n = 1'b1;
    #(1ps * $urandom_range(dst_period_ps));
    dst_rst_n = 1'b1;

    for (int unsigned r = 0; r < 2 * ResetsPerSide; r++) begin
      while (delivered < (r + 1) * Transfers / (2 * ResetsPerSide + 1)) @(posedge src_clk);
      if (r % 5 == 4) begin
        wait_in_flight(20 * (src_period_ps > dst_period_ps ? src_period_ps : dst_period_ps));
      end else begin
        wait_in_flight(3 * (src_period_ps < dst_period_ps ? src_period_ps : dst_period_ps));
      end
      if (r % 2 == 0) pulse_src_reset();
      else pulse_dst_reset();
    end
    while (delivered < Transfers) @(posedge src_clk);

    // Short resets of each side, shorter than two periods of the other clock,
    // swept over one transfer from its fire until the source has seen its
    // acknowledge
    slow_period_ps = src_period_ps > dst_period_ps ? src_period_ps : dst_period_ps;
    sweep_window_ps = 12 * (src_period_ps + dst_period_ps);
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned k = 0; k < SweepSteps; k++) begin
        int unsigned other_ps;
        int unsigned length_ps;

        other_ps  = side == 1 ? src_period_ps : dst_period_ps;
        length_ps = $urandom_range(2 * other_ps - 1, 100);
        wait_in_flight(0);
        pulse_short(side == 1, k * sweep_window_ps / SweepSteps +
                    $urandom_range(sweep_window_ps / SweepSteps), length_ps);
      end
    end
    if (sweep_before_delivery == 0 || sweep_after_delivery == 0) begin
      fail("the reset sweep missed a transfer before or after its delivery");
    end
    stop_source = 1'b1;

    // let the last transfer settle
    #(1ps * 40 * (src_period_ps + dst_period_ps));
    if (in_flight && !flight_delivered) fail("last transfer neither delivered nor dropped");
    if (first_after_src_pending || first_after_dst_pending) begin
      fail("a transfer offered right after a reset was not delivered");
    end
    if (src_resets_in_flight == 0 || dst_resets_in_flight == 0) begin
      fail("no reset hit a transfer in flight");
    end
    if (delivered_first_after_src_reset == 0 || delivered_first_after_dst_reset == 0) begin
      fail("no transfer offered right after a reset was delivered");
    end
    $display("delivered %0d dropped %0d in flight at source reset %0d", delivered, dropped,
             lost_to_src_reset);
    $display("first transfer after a reset delivered: source %0d destination %0d",
             delivered_first_after_src_reset, delivered_first_after_dst_reset);
    $display("resets in flight: source %0d destination %0d", src_resets_in_flight,
             dst_resets_in_flight);
    $display("swept resets: before delivery %0d, after delivery %0d", sweep_before_delivery,
             sweep_after_delivery);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
