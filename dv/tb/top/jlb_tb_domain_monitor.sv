// ============================================================================
// jlb_tb_domain_monitor.sv
// Pattern boundaries and reseed stalls from the clock enables
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_domain_monitor (
    input int unsigned pattern_cycles,
    input int unsigned patterns_expected,
    input logic launch_shift,
    input int unsigned chain_len,
    input logic clk,
    input logic rst_n,
    input logic dom_clk_en,
    input logic dom_scan_en,
    input logic dom_iso_req,
    input logic dom_rst_req,
    input logic dom_pwr_on
);

  // Deviations printed in one run
  localparam int unsigned ShownMax = 10;

  longint      cycle;
  longint      last_boundary;
  bit          boundary_valid;
  bit          armed;
  int unsigned captures;
  int unsigned patterns;
  longint      stall_cycles;
  longint      total_patterns;
  longint      intervals;
  int unsigned max_extra;
  int unsigned max_extra_pattern;
  int unsigned short_intervals;

  // Launch on shift
  bit          los_shifted;
  bit          los_captured;
  bit          los_last_shift;
  int unsigned los_pulses;
  bit          los_pending;
  string       los_pending_reason;
  int unsigned errors;
  string       first_error;

  // ==========================================================================
  // Pattern boundary
  // ==========================================================================

  // The interval between the boundaries of two patterns is exactly the
  // pattern time when nothing waits, and anything above is a stall
  task automatic boundary();
    longint interval;

    patterns <= patterns + 1;
    total_patterns++;
    if (boundary_valid) begin
      interval = cycle - last_boundary;
      intervals++;
      if (interval > pattern_cycles) begin
        stall_cycles += interval - pattern_cycles;
        if (interval - pattern_cycles > 4 * pattern_cycles)
          $display("%m: pattern %0d waited %0d cycles at cycle %0d", patterns,
                   interval - pattern_cycles, cycle);
        if (interval - pattern_cycles > max_extra) begin
          max_extra = interval - pattern_cycles;
          max_extra_pattern = patterns;
        end
      end else if (interval < pattern_cycles) begin
        short_intervals++;
      end
    end
    last_boundary  <= cycle;
    boundary_valid <= 1'b1;
  endtask

  // ==========================================================================
  // LOS deviations
  // ==========================================================================

  // After an abort the ports show clock enable high and scan enable low until
  // the domain reset, which looks like extra capture pulses. A deviation is
  // therefore held until a later shift pulse shows that the session went on.
  task automatic los_deviation(input string reason);
    if (!los_pending) begin
      los_pending = 1'b1;
      los_pending_reason = $sformatf("cycle %0d, pattern %0d: %s", cycle, patterns, reason);
    end
  endtask

  task automatic los_confirm();
    if (!los_pending) return;
    errors++;
    if (errors == 1) first_error = los_pending_reason;
    if (errors <= ShownMax) $display("%m: LOS sequence: %s", los_pending_reason);
    los_pending = 1'b0;
  endtask

  // A LOS pattern is L shift pulses, the last of them the launch, then one
  // capture pulse with scan enable low in the next cycle. The capture is the
  // pattern boundary. Pulses of the final phase P are not followed by one.
  task automatic los_cycle();
    if (dom_clk_en && dom_scan_en) begin
      los_confirm();
      if (los_captured) begin
        los_captured = 1'b0;
        los_pulses   = 0;
      end
      // an abort never gives a shift pulse, so this one counts at once
      if (los_pulses == chain_len) begin
        los_deviation($sformatf("shift pulse %0d of a phase", chain_len + 1));
        los_confirm();
      end
      los_pulses++;
      los_shifted    = 1'b1;
      los_last_shift = 1'b1;
    end else if (dom_clk_en && los_shifted) begin
      if (los_captured) begin
        los_deviation("second capture pulse in one pattern");
      end else if (patterns < patterns_expected) begin
        // only a capture on time is a pattern boundary
        if (!los_last_shift) los_deviation("capture pulse not in the cycle after the launch");
        else if (los_pulses != chain_len)
          los_deviation($sformatf("capture after %0d shift pulses, expected %0d", los_pulses,
                                  chain_len));
        else boundary();
        los_captured = 1'b1;
      end
      los_last_shift = 1'b0;
    end else begin
      los_last_shift = 1'b0;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!dom_iso_req || dom_rst_req || !rst_n || !dom_pwr_on) begin
      armed <= 1'b0;
      captures <= 0;
      boundary_valid <= 1'b0;
      if (!dom_iso_req) patterns <= 0;
      los_shifted = 1'b0;
      los_captured = 1'b0;
      los_last_shift = 1'b0;
      los_pulses = 0;
      los_pending = 1'b0;
    end else if (launch_shift) begin
      los_cycle();
    end else if (dom_clk_en && dom_scan_en) begin
      armed <= 1'b1;
      captures <= 0;
    end else if (dom_clk_en && !dom_scan_en && armed && patterns < patterns_expected) begin
      // LOC: a launch and a capture pulse, the boundary at the second
      if (captures == 1) begin
        armed <= 1'b0;
        captures <= 0;
        boundary();
      end else begin
        captures <= captures + 1;
      end
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    first_error = "";
    los_shifted = 1'b0;
    los_captured = 1'b0;
    los_last_shift = 1'b0;
    los_pulses = 0;
    los_pending = 1'b0;
  end

endmodule
