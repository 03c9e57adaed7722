// ============================================================================
// tb_top_cover.svh
// Top-level stimulus for otherwise unreached cover points
// ============================================================================

// ==========================================================================
// Domain powered down at admission
// ==========================================================================

// +pwr_off_domain=D +pwr_off_cycles=N power domain D down from the release of
// rst_n for N cycles, so that its descriptors are examined while it is off.
initial begin
  int unsigned off_domain;
  int unsigned off_cycles;
  if ($value$plusargs("pwr_off_domain=%d", off_domain) &&
      $value$plusargs("pwr_off_cycles=%d", off_cycles)) begin
    wait (rst_n);
    @(negedge clk);
    u_device.dom_pwr_on[off_domain] = 1'b0;
    $display("pwr_off: domain %0d power off at cycle %0d", off_domain, cycle);
    repeat (off_cycles) @(posedge clk);
    @(negedge clk);
    u_device.dom_pwr_on[off_domain] = 1'b1;
    $display("pwr_off: domain %0d power on at cycle %0d", off_domain, cycle);
  end
end

// ==========================================================================
// Group sessions
// ==========================================================================

c_top_group_two: cover property (@(posedge clk) group_start_p && group_start_count == 2);
c_top_group_three: cover property (@(posedge clk) group_start_p && group_start_count == 3);
c_top_group_four: cover property (@(posedge clk) group_start_p && group_start_count == 4);
c_top_group_memory: cover property (@(posedge clk) group_start_p && group_start_memory);
c_top_group_fault_one: cover property (@(posedge clk) group_fault_one_p);

// ==========================================================================
// Launch on shift
// ==========================================================================

c_top_los_wait: cover property (@(posedge clk) los_cover_wait);
c_top_los_settle0: cover property (@(posedge clk) los_cover_settle0);
c_top_los_divider: cover property (@(posedge clk) los_cover_divider);
c_top_los_abort: cover property (@(posedge clk) los_cover_abort);
