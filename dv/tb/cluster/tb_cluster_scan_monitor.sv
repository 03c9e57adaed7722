// ============================================================================
// tb_cluster_scan_monitor.sv
// Cycle-by-cycle check of the shift and capture sequence
// ============================================================================

module tb_cluster_scan_monitor (
    input  logic        clk,
    input  int unsigned cycle,
    input  logic        armed,
    input  logic        launch_shift,
    input  int unsigned patterns,
    input  int unsigned length,
    input  int unsigned divider,
    input  int unsigned settle,
    input  int unsigned reseed,
    input  logic        dom_clk_en,
    input  logic        dom_scan_en,
    input  logic        ep_seq_start_p,
    input  logic        ep_seq_abort,
    input  logic        seq_ep_busy,
    input  logic        seq_ep_seed_pop_p,
    output int unsigned errors,
    output logic        started,
    output logic        done,
    output int unsigned pulses,
    output int unsigned captures,
    output int unsigned seed_pops,
    output int unsigned wait_cycles,
    output int unsigned pattern_min,
    output int unsigned pattern_max,
    output int unsigned session_cycles,
    output logic        abort_seen,
    output int unsigned abort_part,
    output int unsigned abort_phase,
    output int unsigned abort_cycle
);

  // Deviations beyond this count in one session are counted, not printed
  localparam int unsigned ShownMax = 40;

  // Parts of the sequence, also reported for the cycle an abort meets
  localparam int unsigned PartIdle = 0;
  localparam int unsigned PartLeadIn = 1;
  localparam int unsigned PartWait = 2;
  localparam int unsigned PartShift = 3;
  localparam int unsigned PartLaunch = 4;
  localparam int unsigned PartCapture = 5;
  localparam int unsigned PartLeadSettle = 6;
  localparam int unsigned PartTrailSettle = 7;
  localparam int unsigned PartEndSettle = 8;
  localparam int unsigned PartDone = 9;

  typedef enum int unsigned {
    MON_IDLE,
    MON_GAP,
    MON_LEAD_IN,
    MON_WAIT,
    MON_PULSE,
    MON_PULSE_GAP,
    MON_LEAD_SETTLE,
    MON_LAUNCH,
    MON_CAPTURE,
    MON_TRAIL_SETTLE,
    MON_END_SETTLE,
    MON_DONE,
    MON_ABORTED
  } mon_state_e;

  mon_state_e  state;
  logic        armed_q;
  int unsigned phase;
  int unsigned pulse;
  int unsigned count;
  int unsigned start_cycle;
  int unsigned phase_start;
  logic        waited;
  int unsigned wait_pop_cycle;
  logic        wait_pop;
  int unsigned shown;

  initial begin
    state = MON_IDLE;
    armed_q = 1'b0;
    errors = 0;
    shown = 0;
    started = 1'b0;
    done = 1'b0;
    abort_seen = 1'b0;
  end

  function automatic string mode_name();
    return launch_shift ? "LOS" : "LOC";
  endfunction

  function automatic int unsigned lead_in();
    return (settle > 0) ? settle : 1;
  endfunction

  function automatic int unsigned pattern_time();
    if (launch_shift) return (length - 1) * divider + 2 + settle;
    return length * divider + 2 + 2 * settle;
  endfunction

  // From the cycle of the accepted start to the last busy cycle, without waits
  function automatic int unsigned session_time();
    if (launch_shift)
      return 2 + lead_in() + patterns * pattern_time() + (length - 1) * divider + 1 + settle - 1;
    return 2 + lead_in() + patterns * pattern_time() + length * divider + settle - 1;
  endfunction

  task automatic deviation(input string message);
    errors++;
    shown++;
    if (shown <= ShownMax)
      $error("[%0d] scan monitor %s L=%0d D=%0d S=%0d phase %0d pulse %0d: %s", cycle,
             mode_name(), length, divider, settle, phase, pulse, message);
    else if (shown == ShownMax + 1)
      $error("[%0d] scan monitor: further deviations of this session are only counted", cycle);
  endtask

  task automatic expect_enables(input logic clk_en, input logic scan_en, input logic busy,
                                input string part);
    if (dom_clk_en != clk_en || dom_scan_en != scan_en)
      deviation($sformatf("%s: clock enable %0d scan enable %0d, expected %0d %0d", part,
                          dom_clk_en, dom_scan_en, clk_en, scan_en));
    if (seq_ep_busy != busy)
      deviation($sformatf("%s: sequencer busy %0d, expected %0d", part, seq_ep_busy, busy));
  endtask

  // ==========================================================================
  // Phase ends
  // ==========================================================================

  task automatic end_of_phase();
    if (phase < patterns) begin
      count = 0;
      if (launch_shift) state = MON_CAPTURE;
      else state = (settle > 0) ? MON_LEAD_SETTLE : MON_LAUNCH;
    end else begin
      count = 0;
      state = (settle > 0) ? MON_END_SETTLE : MON_DONE;
    end
  endtask

  task automatic end_of_pulse();
    if (pulse + 1 < length) begin
      pulse++;
      state = MON_PULSE;
    end else begin
      end_of_phase();
    end
  endtask

  task automatic end_of_capture_phase();
    phase++;
    pulse = 0;
    waited = 1'b0;
    state = MON_WAIT;
  endtask

  // Shift pulse, one cycle long for the LOS launch
  task automatic take_pulse();
    int unsigned interval;
    pulses++;
    if (pulse == 0) begin
      if (phase > 0) begin
        interval = cycle - phase_start;
        if (interval < pattern_min) pattern_min = interval;
        if (interval > pattern_max) pattern_max = interval;
        if (!waited && interval != pattern_time())
          deviation($sformatf("pattern %0d took %0d cycles without a wait, expected %0d",
                              phase - 1, interval, pattern_time()));
      end
      if (phase < patterns && phase % reseed == 0 && seed_pops <= phase / reseed)
        deviation($sformatf("shift phase %0d started before its seed was popped", phase));
      if (wait_pop && cycle < wait_pop_cycle + 2)
        deviation($sformatf("first pulse %0d cycles after the seed pop, expected 2 or more",
                            cycle - wait_pop_cycle));
      wait_pop = 1'b0;
      phase_start = cycle;
    end
    if ((launch_shift && pulse + 1 == length) || divider == 1) begin
      end_of_pulse();
    end else begin
      count = 0;
      state = MON_PULSE_GAP;
    end
  endtask

  // ==========================================================================
  // Seed pops
  // ==========================================================================

  // The pop of pattern p lies between the last cycle of shift phase p-1 and
  // the first pulse of phase p, at least two cycles ahead of that pulse. A
  // seed present in time is popped by the second-last capture cycle, which the
  // pattern time shows, because a later pop makes a wait.
  task automatic check_pop(input mon_state_e at, input int unsigned phase_at,
                           input logic shift_last);
    int unsigned target;
    logic legal;
    target = seed_pops * reseed;
    if (target >= patterns && patterns > 0) begin
      deviation($sformatf("seed pop %0d beyond the %0d reseed points", seed_pops,
                          (patterns + reseed - 1) / reseed));
    end else if (target == 0) begin
      legal = at inside {MON_GAP, MON_LEAD_IN} || (at == MON_WAIT && phase_at == 0);
      if (!legal) deviation("seed of pattern 0 popped outside the lead-in");
    end else begin
      legal = (shift_last && phase_at == target - 1) ||
          (at inside {MON_LEAD_SETTLE, MON_LAUNCH, MON_CAPTURE, MON_TRAIL_SETTLE} &&
           phase_at == target - 1) || (at == MON_WAIT && phase_at == target);
      if (!legal)
        deviation($sformatf("seed of pattern %0d popped in state %s of phase %0d", target,
                            at.name(), phase_at));
    end
    wait_pop = 1'b1;
    wait_pop_cycle = cycle;
    seed_pops++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    mon_state_e  at;
    int unsigned phase_at;
    logic        shift_last;
    int unsigned part;

    // new session
    if (armed && !armed_q) begin
      state = MON_IDLE;
      shown = 0;
      errors = 0;
      started = 1'b0;
      done = 1'b0;
      pulses = 0;
      captures = 0;
      seed_pops = 0;
      wait_cycles = 0;
      pattern_min = '1;
      pattern_max = 0;
      session_cycles = 0;
      abort_seen = 1'b0;
      abort_part = PartIdle;
      abort_phase = 0;
      phase = 0;
      pulse = 0;
      waited = 1'b0;
      wait_pop = 1'b0;
    end
    armed_q <= armed;

    if (armed) begin
      at = state;
      phase_at = phase;
      shift_last = 1'b0;
      part = PartIdle;
      case (state)
        MON_IDLE: begin
          expect_enables(1'b1, 1'b0, 1'b0, "before the start");
          if (ep_seq_start_p && !ep_seq_abort) begin
            started = 1'b1;
            start_cycle = cycle;
            state = MON_GAP;
          end
        end
        MON_GAP: begin
          expect_enables(1'b1, 1'b0, 1'b0, "cycle after the start");
          count = 0;
          state = MON_LEAD_IN;
        end
        MON_LEAD_IN: begin
          part = PartLeadIn;
          expect_enables(1'b0, 1'b1, 1'b1, "lead-in");
          count++;
          if (count == lead_in()) begin
            phase = 0;
            pulse = 0;
            waited = 1'b0;
            wait_pop = 1'b0;
            state = MON_WAIT;
          end
        end
        MON_WAIT: begin
          if (dom_clk_en && dom_scan_en) begin
            part = PartShift;
            if (!seq_ep_busy) deviation("first shift pulse: sequencer busy 0, expected 1");
            shift_last = (launch_shift || divider == 1) && length == 1;
            if (launch_shift && length == 1 && phase < patterns) part = PartLaunch;
            take_pulse();
          end else begin
            part = PartWait;
            expect_enables(1'b0, 1'b1, 1'b1, "wait");
            wait_cycles++;
            waited = 1'b1;
          end
        end
        MON_PULSE: begin
          part = PartShift;
          shift_last = (launch_shift || divider == 1) && pulse + 1 == length;
          if (launch_shift && pulse + 1 == length && phase < patterns) part = PartLaunch;
          expect_enables(1'b1, 1'b1, 1'b1,
                         (part == PartLaunch) ? "launch pulse" : "shift pulse");
          take_pulse();
        end
        MON_PULSE_GAP: begin
          part = PartShift;
          expect_enables(1'b0, 1'b1, 1'b1, "cycle between shift pulses");
          count++;
          if (count + 1 == divider) begin
            shift_last = pulse + 1 == length;
            end_of_pulse();
          end
        end
        MON_LEAD_SETTLE: begin
          part = PartLeadSettle;
          expect_enables(1'b0, 1'b0, 1'b1, "settle before the launch");
          count++;
          if (count == settle) state = MON_LAUNCH;
        end
        MON_LAUNCH: begin
          part = PartLaunch;
          expect_enables(1'b1, 1'b0, 1'b1, "launch pulse");
          state = MON_CAPTURE;
        end
        MON_CAPTURE: begin
          part = PartCapture;
          expect_enables(1'b1, 1'b0, 1'b1, "capture pulse");
          captures++;
          count = 0;
          if (settle == 0) begin
            end_of_capture_phase();
          end else begin
            state = MON_TRAIL_SETTLE;
          end
        end
        MON_TRAIL_SETTLE: begin
          part = PartTrailSettle;
          expect_enables(1'b0, 1'b1, 1'b1, "settle after the capture");
          count++;
          if (count == settle) begin
            end_of_capture_phase();
          end
        end
        MON_END_SETTLE: begin
          part = PartEndSettle;
          expect_enables(1'b0, 1'b0, 1'b1, "settle after the last shift phase");
          count++;
          if (count == settle) state = MON_DONE;
        end
        MON_DONE: begin
          part = PartDone;
          if (!done) begin
            done = 1'b1;
            session_cycles = cycle - 1 - start_cycle;
            if (session_cycles != session_time() + wait_cycles)
              deviation($sformatf("session of %0d cycles to the last busy cycle, expected %0d",
                                  session_cycles, session_time() + wait_cycles));
          end
          expect_enables(1'b1, 1'b0, 1'b0, "after the session");
        end
        MON_ABORTED: begin
          part = PartDone;
          expect_enables(1'b1, 1'b0, 1'b0, "after the abort");
        end
        default: ;
      endcase

      if (seq_ep_seed_pop_p) begin
        if (at inside {MON_IDLE, MON_DONE, MON_ABORTED, MON_END_SETTLE}) deviation("seed pop outside a session");
        else check_pop(at, phase_at, shift_last);
      end

      // The cycle in which the abort is first high still runs as planned
      if (ep_seq_abort && !abort_seen && at != MON_ABORTED) begin
        abort_seen = 1'b1;
        abort_part = part;
        abort_phase = phase_at;
        abort_cycle = cycle;
        if (at != MON_IDLE) state = MON_ABORTED;
      end
    end
  end

endmodule
