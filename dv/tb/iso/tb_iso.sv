// ============================================================================
// tb_iso.sv
// Unit testbench for the isolation controller
// ============================================================================

`timescale 1ns / 1ps

module tb_iso;
  import jlb_pkg::*;

  localparam realtime HalfPeriod = 1.111ns;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Never = 32'hFFFF_FFFF;
  // Synchronizer and registered outputs
  localparam int unsigned Slack = 8;

  logic                clk;
  logic                por_n;
  logic                rst_n;
  logic                dom_pwr_on;
  logic [TimeoutW-1:0] ep_iso_timeout;
  logic                ep_iso_isolate_req;
  logic                ep_iso_restore_req;
  logic                iso_ep_isolated;
  logic                iso_ep_restored;
  logic                iso_ep_error;
  logic                iso_ep_in_function;
  logic                iso_seq_force_clk;
  logic                dom_iso_req;
  logic                dom_rst_req;
  logic                dom_iso_ack;
  logic                dom_rst_ack;
  logic                dom_rep_update;
  logic                dom_repair_done;

  jlb_iso u_dut (
      .clk               (clk),
      .por_n             (por_n),
      .rst_n             (rst_n),
      .dom_pwr_on        (dom_pwr_on),
      .ep_iso_timeout    (ep_iso_timeout),
      .ep_iso_isolate_req(ep_iso_isolate_req),
      .ep_iso_restore_req(ep_iso_restore_req),
      .iso_ep_isolated   (iso_ep_isolated),
      .iso_ep_restored   (iso_ep_restored),
      .iso_ep_error      (iso_ep_error),
      .iso_ep_in_function(iso_ep_in_function),
      .iso_seq_force_clk (iso_seq_force_clk),
      .dom_iso_req       (dom_iso_req),
      .dom_rst_req       (dom_rst_req),
      .dom_iso_ack       (dom_iso_ack),
      .dom_rst_ack       (dom_rst_ack),
      .dom_pwr_on_async  (dom_pwr_on),
      .dom_rep_update    (dom_rep_update),
      .dom_repair_done   (dom_repair_done)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  int unsigned errors;

  task automatic fail(input string reason);
    errors++;
    if (errors < 10) $display("%t error: %s", $realtime, reason);
  endtask

  // ==========================================================================
  // Domain responder
  // ==========================================================================

  // Each acknowledge follows its request after the set number of cycles.
  // A powered-down domain drives both acknowledges low.
  int unsigned iso_rise_delay;
  int unsigned iso_fall_delay;
  int unsigned rst_rise_delay;
  int unsigned rst_fall_delay;
  int unsigned iso_count;
  int unsigned rst_count;
  // A faulty domain that holds its reset acknowledge high
  logic        rst_ack_stuck_high;

  always @(posedge clk) begin
    if (!dom_pwr_on) begin
      dom_iso_ack <= 1'b0;
      dom_rst_ack <= 1'b0;
      iso_count   <= 0;
      rst_count   <= 0;
    end else if (rst_ack_stuck_high) begin
      dom_rst_ack <= 1'b1;
      rst_count   <= 0;
      if (dom_iso_req != dom_iso_ack) begin
        if (iso_count + 1 >= (dom_iso_req ? iso_rise_delay : iso_fall_delay)) begin
          dom_iso_ack <= dom_iso_req;
          iso_count   <= 0;
        end else begin
          iso_count <= iso_count + 1;
        end
      end else begin
        iso_count <= 0;
      end
    end else begin
      if (dom_iso_req != dom_iso_ack) begin
        if (iso_count + 1 >= (dom_iso_req ? iso_rise_delay : iso_fall_delay)) begin
          dom_iso_ack <= dom_iso_req;
          iso_count   <= 0;
        end else begin
          iso_count <= iso_count + 1;
        end
      end else begin
        iso_count <= 0;
      end
      if (dom_rst_req != dom_rst_ack) begin
        if (rst_count + 1 >= (dom_rst_req ? rst_rise_delay : rst_fall_delay)) begin
          dom_rst_ack <= dom_rst_req;
          rst_count   <= 0;
        end else begin
          rst_count <= rst_count + 1;
        end
      end else begin
        rst_count <= 0;
      end
    end
  end

  // ==========================================================================
  // Handshake monitor, from the domain side
  // ==========================================================================

  logic iso_req_prev;
  logic rst_req_prev;
  int unsigned reset_phase;
  logic reset_done;
  int unsigned resets_completed;
  int unsigned reset_requests;
  int unsigned releases;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      iso_req_prev <= 1'b0;
      rst_req_prev <= 1'b0;
      reset_phase  <= 0;
      reset_done   <= 1'b0;
    end else begin
      iso_req_prev <= dom_iso_req;
      rst_req_prev <= dom_rst_req;
      if (dom_iso_req && !iso_req_prev) begin
        if (dom_iso_ack) fail("iso_req raised while iso_ack is still high");
        reset_done <= 1'b0;
      end
      if (dom_rst_req && !rst_req_prev) begin
        if (!dom_iso_req || !dom_iso_ack) fail("reset requested before isolation was acknowledged");
        if (dom_rst_ack) fail("rst_req raised while rst_ack is still high");
        reset_phase <= 1;
        reset_requests++;
      end
      if (reset_phase == 1 && dom_rst_req && dom_rst_ack) reset_phase <= 2;
      // withdrawn before the domain acknowledged
      if (reset_phase == 1 && !dom_rst_req) reset_phase <= 0;
      if (reset_phase == 2 && !dom_rst_req && !dom_rst_ack) begin
        reset_phase <= 0;
        reset_done  <= 1'b1;
        resets_completed++;
      end
      if (!dom_iso_req && iso_req_prev) begin
        if (!reset_done) fail("iso_req fell before a completed reset");
        releases++;
      end
      if (dom_rst_req && !dom_iso_req) fail("rst_req high without iso_req");
      if (dom_rst_req && !iso_seq_force_clk) fail("clock enable not forced during reset");
    end
  end

  // ==========================================================================
  // Endpoint side tasks
  // ==========================================================================

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait for a condition with a bound, as the endpoint would
  task automatic wait_isolated(input int unsigned bound, output int unsigned waited);
    waited = 0;
    while (!iso_ep_isolated && !iso_ep_error && waited < bound) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic wait_restored(input int unsigned bound, output int unsigned waited);
    waited = 0;
    while (!iso_ep_restored && waited < bound) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic wait_in_function(input int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (!iso_ep_in_function && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (!iso_ep_in_function) fail("domain not back in function");
    if (dom_iso_req) fail("iso_req still high");
  endtask

  // One session as the endpoint runs it: isolate, hold, restore
  task automatic session(input int unsigned hold_cycles, input logic expect_error);
    int unsigned waited;
    int unsigned bound;
    bound = (iso_rise_delay == Never) ? 16 * ep_iso_timeout + 4 * Slack :
        iso_rise_delay + 16 * ep_iso_timeout + 4 * Slack;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(bound, waited);
    if (!iso_ep_isolated && !iso_ep_error) fail("isolation not reported");
    if (iso_ep_isolated && !iso_ep_error && !dom_iso_ack) fail("isolated before the acknowledge");
    if (!iso_ep_error) wait_cycles(hold_cycles);
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    while (!iso_ep_restored && !iso_ep_error) @(posedge clk);
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    if (iso_ep_error != expect_error) fail("unexpected error state at session end");
  endtask

  task automatic set_prompt();
    iso_rise_delay = $urandom_range(6, 1);
    iso_fall_delay = $urandom_range(6, 1);
    rst_rise_delay = $urandom_range(6, 1);
    rst_fall_delay = $urandom_range(6, 1);
  endtask

  int unsigned requests_at_release;
  logic        isolated_at_release;

  // Controller reset: asserted between edges, released after a rising edge
  task automatic pulse_rst_n(input int unsigned cycles);
    #(1ps * $urandom_range(2000, 100));
    rst_n = 1'b0;
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    wait_cycles(cycles);
    #0.1ns;
    rst_n = 1'b1;
    requests_at_release = reset_requests;
    isolated_at_release = dom_iso_req;
  endtask

  task automatic pulse_power(input int unsigned cycles);
    #(1ps * $urandom_range(2000, 100));
    dom_pwr_on = 1'b0;
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    wait_cycles(cycles);
    #0.1ns;
    dom_pwr_on = 1'b1;
    requests_at_release = reset_requests;
    isolated_at_release = dom_iso_req;
  endtask

  // iso_req must stay high while the controller is reset or powered down
  task automatic check_held_high(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (!dom_iso_req) fail("isolation dropped by a controller reset or power-down");
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic scenario_prompt();
    for (int n = 0; n < 40; n++) begin
      set_prompt();
      ep_iso_timeout = 16'd4;
      session($urandom_range(50, 0), 1'b0);
      wait_in_function(200);
      wait_cycles($urandom_range(5, 0));
    end
    if (resets_completed != 40 || releases != 40) fail("not every session reset and released");
  endtask

  // The update strobe is driven between edges, as from a flop of jlb_bisr
  task automatic pulse_update();
    @(negedge clk);
    dom_rep_update = 1'b1;
    @(negedge clk);
    dom_rep_update = 1'b0;
  endtask

  // Repair-loaded flag: set by the strobe, kept by rst_n, cleared by power-down
  task automatic scenario_repair_flag();
    if (dom_repair_done) fail("repair done set after power-on reset");
    pulse_update();
    if (!dom_repair_done) fail("repair done not set in the cycle after the update");

    pulse_rst_n(5);
    wait_cycles(8);
    if (!dom_repair_done) fail("repair done lost by a controller reset");

    // Power-down: the flag falls two to three cycles after the power input
    @(negedge clk);
    dom_pwr_on = 1'b0;
    wait_cycles(3);
    #0.1ns;
    if (dom_repair_done) fail("repair done kept after a power-down");

    // An update while the synchronized power is low loses to the clear
    pulse_update();
    if (dom_repair_done) fail("repair done set while powered down");

    // Power-down during a controller reset is seen too
    @(negedge clk);
    dom_pwr_on = 1'b1;
    wait_cycles(4);
    pulse_update();
    if (!dom_repair_done) fail("repair done not set after power returned");
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    dom_pwr_on = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    dom_pwr_on = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    if (dom_repair_done) fail("power-down during a controller reset missed");

    // Power-on reset clears it
    wait_cycles(8);
    pulse_update();
    if (!dom_repair_done) fail("repair done not set again");
    @(negedge clk);
    por_n = 1'b0;
    #0.1ns;
    if (dom_repair_done) fail("repair done kept through power-on reset");
    wait_cycles(2);
    @(negedge clk);
    por_n = 1'b1;
    wait_cycles(8);
    if (dom_repair_done) fail("repair done set after power-on reset");
    session(5, 1'b0);
    wait_in_function(200);
  endtask

  task automatic scenario_late_iso_ack();
    int unsigned start;
    int unsigned waited;
    int unsigned late;
    set_prompt();
    ep_iso_timeout = 16'd2;
    late = 150;
    iso_rise_delay = late;
    start = cycle;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    while (!iso_ep_error) @(posedge clk);
    waited = cycle - start;
    if (waited < 32 || waited > 32 + 16 + Slack) begin
      fail($sformatf("isolation timeout after %0d cycles, expected 32 to 48", waited));
    end
    if (!dom_iso_req) fail("iso_req dropped after the isolation timeout");
    if (dom_iso_ack) fail("acknowledge already high at the timeout");

    // the endpoint gives up at once and asks for the restore
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    while (!dom_iso_ack) begin
      @(posedge clk);
      if (dom_rst_req) fail("reset requested before the late acknowledge");
    end
    wait_in_function(400);
    if (resets_completed != 1) fail("no reset after the late acknowledge");

    // next isolation: the acknowledge must be a fresh one
    set_prompt();
    iso_rise_delay = 60;
    ep_iso_timeout = 16'd8;
    start = cycle;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(400, waited);
    if (iso_ep_error) fail("error on the second isolation");
    if (cycle - start < 60) fail("isolation taken from a stale acknowledge");
    session(10, 1'b0);
    wait_in_function(200);
  endtask

  task automatic scenario_rst_ack_stuck();
    int unsigned start;
    int unsigned waited;
    set_prompt();
    ep_iso_timeout = 16'd3;
    rst_rise_delay = Never;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated || iso_ep_error) fail("prompt isolation failed");
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    while (!dom_rst_req) @(posedge clk);
    start = cycle;
    while (!iso_ep_error) @(posedge clk);
    waited = cycle - start;
    if (waited < 46 || waited > 48 + 16 + Slack) begin
      fail($sformatf("reset timeout after %0d cycles, expected 48 to 64", waited));
    end
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (!dom_iso_req) fail("isolation released after a reset timeout");
      if (dom_rst_req) fail("reset still requested after its timeout");
      if (iso_ep_in_function) fail("in function after a reset timeout");
      if (!iso_ep_error) fail("error not held after a reset timeout");
    end
    if (!iso_ep_restored) fail("restore sequence not reported as ended");

    // a controller reset retries, and the domain now answers
    rst_rise_delay = 3;
    pulse_rst_n(5);
    start = reset_requests;
    wait_in_function(400);
    if (reset_requests != start + 1 || resets_completed != 1) begin
      fail("recovery did not complete one reset");
    end
    if (iso_ep_error) fail("error after a successful recovery");
  endtask

  // The acknowledge is already high when the reset starts and never falls
  task automatic scenario_rst_ack_high();
    int unsigned start;
    int unsigned waited;
    set_prompt();
    ep_iso_timeout = 16'd3;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated || iso_ep_error) fail("prompt isolation failed");
    rst_ack_stuck_high = 1'b1;
    wait_cycles(4);
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    start = cycle;
    waited = 0;
    while (!iso_ep_error && waited < 48 + 16 + 2 * Slack) begin
      @(posedge clk);
      waited++;
    end
    waited = cycle - start;
    if (!iso_ep_error) begin
      fail("no error for a reset acknowledge that never fell");
    end else if (waited < 48 || waited > 48 + 16 + Slack) begin
      fail($sformatf("reset start timeout after %0d cycles, expected 48 to 64", waited));
    end
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (!dom_iso_req) fail("isolation released after a reset timeout");
      if (dom_rst_req) fail("reset requested while the acknowledge is high");
      if (iso_ep_in_function) fail("in function after a reset timeout");
      if (!iso_ep_error) fail("error not held after a reset timeout");
    end
    if (!iso_ep_restored) fail("restore sequence not reported as ended");
    if (reset_requests != 0) fail("reset requested while the acknowledge was high");

    // once the domain lets go, a controller reset runs one reset and releases it
    rst_ack_stuck_high = 1'b0;
    rst_rise_delay = 3;
    wait_cycles(10);
    pulse_rst_n(5);
    start = reset_requests;
    wait_in_function(400);
    if (reset_requests != start + 1 || resets_completed != 1) begin
      fail("recovery did not complete one reset");
    end
    if (iso_ep_error) fail("error after a successful recovery");
  endtask

  task automatic scenario_rst_n_pulse();
    int unsigned waited;
    int unsigned down_cycles;
    int unsigned requests_before;
    for (int n = 0; n < 20; n++) begin
      set_prompt();
      ep_iso_timeout = 16'd4;
      @(negedge clk);
      ep_iso_isolate_req = 1'b1;
      wait_isolated(100, waited);
      if (n % 2 == 1) begin
        // hit the reset handshake itself
        @(negedge clk);
        ep_iso_restore_req = 1'b1;
        while (!dom_rst_req) @(posedge clk);
        wait_cycles($urandom_range(4, 0));
      end else begin
        wait_cycles($urandom_range(20, 0));
      end
      if (n % 2 == 1) begin
        // the handshake may complete before the controller reset lands
        pulse_rst_n($urandom_range(10, 1));
      end else begin
        down_cycles = $urandom_range(10, 1);
        fork
          pulse_rst_n(down_cycles);
          check_held_high(down_cycles + 3);
        join
      end
      // recovery needs no endpoint request, and runs exactly one reset
      requests_before = requests_at_release;
      wait_in_function(500);
      if (reset_requests != requests_before + (isolated_at_release ? 1 : 0)) begin
        fail("recovery after rst_n did not run exactly one reset");
      end
    end
  endtask

  task automatic scenario_pwr_glitch();
    int unsigned waited;
    int unsigned down_cycles;
    int unsigned resets_before;
    for (int n = 0; n < 20; n++) begin
      set_prompt();
      ep_iso_timeout = 16'd4;
      @(negedge clk);
      ep_iso_isolate_req = 1'b1;
      wait_isolated(100, waited);
      wait_cycles($urandom_range(20, 0));
      down_cycles = $urandom_range(30, 1);
      fork
        pulse_power(down_cycles);
        check_held_high(down_cycles + 3);
      join
      resets_before = requests_at_release;
      if (!isolated_at_release) fail("isolation lost over the power-down");
      while (dom_iso_req) @(posedge clk);
      if (reset_requests != resets_before + 1) fail("no reset after power returned");
      wait_in_function(500);
    end
  endtask

  // A controller reset released during the release handshake, with the acknowledge still high
  task automatic scenario_boot_release();
    int unsigned requests_before;
    int unsigned ack_fall;
    int unsigned waited;
    set_prompt();
    ep_iso_timeout = 16'd16;
    iso_fall_delay = 120;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated || iso_ep_error) fail("prompt isolation failed");
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    while (dom_iso_req) @(posedge clk);
    wait_cycles(10);
    if (!dom_iso_ack) fail("acknowledge fell before the controller reset");
    requests_before = reset_requests;
    pulse_rst_n(5);
    if (isolated_at_release) fail("iso_req high at the controller reset release");
    while (dom_iso_ack) begin
      @(posedge clk);
      if (dom_iso_req) fail("iso_req raised while the acknowledge is high after a reset");
      if (iso_ep_in_function) begin
        fail("in function while dom_iso_ack is high");
        break;
      end
    end
    ack_fall = cycle;
    while (!iso_ep_in_function && cycle - ack_fall < 4 * Slack) @(posedge clk);
    if (!iso_ep_in_function) fail("not in function after the acknowledge fell");
    if (iso_ep_error) fail("error on a release within the timeout");
    if (reset_requests != requests_before) fail("reset requested by a release recovery");
    if (dom_iso_req || dom_rst_req) fail("requests high after the release recovery");

    set_prompt();
    ep_iso_timeout = 16'd4;
    session(5, 1'b0);
    wait_in_function(200);
  endtask

  // The reset acknowledge stays high after dom_rst_req falls
  task automatic scenario_rst_ack_no_fall();
    int unsigned start;
    int unsigned waited;
    set_prompt();
    ep_iso_timeout = 16'd3;
    rst_fall_delay = Never;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated || iso_ep_error) fail("prompt isolation failed");
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    while (!dom_rst_req) @(posedge clk);
    while (dom_rst_req) @(posedge clk);
    start  = cycle;
    waited = 0;
    while (!iso_ep_error && waited < 48 + 16 + 2 * Slack) begin
      @(posedge clk);
      waited++;
    end
    waited = cycle - start;
    if (!iso_ep_error) begin
      fail("no error for a reset acknowledge that stayed high");
    end else if (waited < 46 || waited > 48 + 16 + Slack) begin
      fail($sformatf("reset release timeout after %0d cycles, expected 48 to 64", waited));
    end
    if (!iso_ep_restored) fail("restore not reported with the reset timeout");
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (!dom_iso_req) fail("isolation released after a reset timeout");
      if (dom_rst_req) fail("reset requested again after its timeout");
      if (iso_ep_in_function) fail("in function after a reset timeout");
      if (!iso_ep_error) fail("error not held after a reset timeout");
    end
    if (releases != 0) fail("domain released after a reset timeout");

    // the domain lets go, and a controller reset runs one full reset
    rst_fall_delay = 3;
    wait_cycles(10);
    pulse_rst_n(5);
    start = reset_requests;
    wait_in_function(400);
    if (reset_requests != start + 1) fail("recovery did not run exactly one reset");
    if (iso_ep_error) fail("error after a successful recovery");
  endtask

  // The isolation acknowledge is held past the timeout at release, then falls
  task automatic scenario_late_release();
    int unsigned start;
    int unsigned waited;
    int unsigned ack_fall;
    set_prompt();
    ep_iso_timeout = 16'd2;
    iso_fall_delay = 150;
    @(negedge clk);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated || iso_ep_error) fail("prompt isolation failed");
    @(negedge clk);
    ep_iso_restore_req = 1'b1;
    while (dom_iso_req) @(posedge clk);
    start = cycle;
    while (!iso_ep_error && dom_iso_ack) @(posedge clk);
    waited = cycle - start;
    if (!iso_ep_error) begin
      fail("no error for a release acknowledged late");
    end else if (waited < 32 || waited > 32 + 16 + Slack) begin
      fail($sformatf("release timeout after %0d cycles, expected 32 to 48", waited));
    end
    wait_cycles(2);
    if (!iso_ep_restored) fail("restore not reported with the release timeout");
    if (iso_ep_in_function) fail("in function while dom_iso_ack is high");

    // the endpoint keeps both requests up until the domain is back
    while (dom_iso_ack) begin
      @(posedge clk);
      if (dom_iso_req || dom_rst_req) fail("request raised during the late release");
      if (!iso_ep_error) fail("error dropped before the domain was in function");
      if (iso_ep_in_function) begin
        fail("in function while dom_iso_ack is high");
        break;
      end
    end
    ack_fall = cycle;
    while (!iso_ep_in_function && cycle - ack_fall < 4 * Slack) @(posedge clk);
    if (!iso_ep_in_function) fail("not in function after the late acknowledge fell");
    wait_cycles(Slack);
    if (!iso_ep_error) fail("error cleared while the endpoint requests are still high");
    @(negedge clk);
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    wait_cycles(Slack);
    if (iso_ep_error) fail("error held after in function with both requests low");
    if (resets_completed != 1 || releases != 1) fail("late release did not count one session");

    set_prompt();
    ep_iso_timeout = 16'd4;
    session(5, 1'b0);
    wait_in_function(200);
  endtask

  // A request in the first cycle after por_n, rst_n and power-up
  task automatic scenario_first_cycle();
    int unsigned waited;
    set_prompt();
    ep_iso_timeout = 16'd4;

    por_n = 1'b0;
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    wait_cycles(3);
    if (dom_iso_req || dom_rst_req) fail("requests high in power-on reset");
    @(posedge clk);
    #0.1ns;
    por_n = 1'b1;
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated) fail("request in the first cycle after por_n lost");
    session(5, 1'b0);
    wait_in_function(200);

    pulse_rst_n(4);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated) fail("request in the first cycle after rst_n lost");
    session(5, 1'b0);
    wait_in_function(200);

    pulse_power(4);
    ep_iso_isolate_req = 1'b1;
    wait_isolated(100, waited);
    if (!iso_ep_isolated) fail("request in the first cycle after power-up lost");
    session(5, 1'b0);
    wait_in_function(200);
    if (resets_completed != 3) fail("not every session reset the domain");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string scenario;

  initial begin
    errors = 0;
    cycle = 0;
    resets_completed = 0;
    reset_requests = 0;
    releases = 0;
    por_n = 1'b1;
    rst_n = 1'b1;
    dom_pwr_on = 1'b1;
    dom_iso_ack = 1'b0;
    dom_rst_ack = 1'b0;
    iso_count = 0;
    rst_count = 0;
    rst_ack_stuck_high = 1'b0;
    dom_rep_update = 1'b0;
    ep_iso_timeout = 16'd4;
    ep_iso_isolate_req = 1'b0;
    ep_iso_restore_req = 1'b0;
    set_prompt();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "prompt";
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    por_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(3);
    #0.1ns;
    por_n = 1'b1;
    rst_n = 1'b1;
    wait_cycles(6);
    if (dom_iso_req || !iso_ep_in_function) fail("not in function after power-on reset");

    case (scenario)
      "prompt": scenario_prompt();
      "late_iso_ack": scenario_late_iso_ack();
      "rst_ack_stuck": scenario_rst_ack_stuck();
      "rst_ack_high": scenario_rst_ack_high();
      "rst_n_pulse": scenario_rst_n_pulse();
      "pwr_glitch": scenario_pwr_glitch();
      "first_cycle": scenario_first_cycle();
      "boot_release": scenario_boot_release();
      "rst_ack_no_fall": scenario_rst_ack_no_fall();
      "late_release": scenario_late_release();
      "repair_flag": scenario_repair_flag();
      default: fail({"unknown scenario ", scenario});
    endcase

    wait_cycles(10);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in scenario %s", errors, scenario);
    $finish;
  end

endmodule
