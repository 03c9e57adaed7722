# ============================================================================
# jlb_top.sdc
# Timing constraints of the subsystem top
# ============================================================================

# Times are in ps, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period   2222
set tck_period   20000
set port_share   0.30

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# The controller and JTAG clocks come from unrelated sources, so no hold check
# between them means anything. Every crossing path is bounded instead of cut.
# The capture flop of the bundled-data crossing (src_dst_data_q to dst_data_q
# in u_cmd_cdc and u_reply_cdc) loads only after the request toggle has passed
# the two synchronizer flops and two delay flops, so its data must arrive
# within the synchronizer's latency of two destination cycles. One clk period
# is shorter than that for either destination and leaves the rest for
# metastability to settle. The synchronizer and reset synchronizer inputs get
# the same bound, which keeps the request no later than its data.
set cdc_max_delay $clk_period

set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] $cdc_max_delay
set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] $cdc_max_delay
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set clk_inputs [get_ports {
    apb_psel apb_penable apb_pwrite apb_paddr[*] apb_pwdata[*] apb_pstrb[*]
    apb_pprot[*] axi_arready axi_rvalid axi_rid[*] axi_rdata[*] axi_rresp[*]
    axi_rlast trng_valid trng_data[*] otp_key_valid otp_key[*] dom_scan_out[*]
    dom_mem_rdata[*] dom_rep_so[*]
}]

set clk_outputs [get_ports {
    apb_prdata[*] apb_pready apb_pslverr axi_arvalid axi_arid[*] axi_araddr[*]
    axi_arlen[*] axi_arsize[*] axi_arburst[*] axi_arlock axi_arcache[*]
    axi_arprot[*] axi_arqos[*] axi_rready trng_ready fc_event_valid
    fc_event_domain[*] fc_event_verdict[*] fc_alarm irq dom_scan_in[*]
    dom_scan_en[*] dom_clk_en[*] dom_iso_req[*] dom_rst_req[*] dom_mem_test_en[*]
    dom_mem_sel[*] dom_mem_addr[*] dom_mem_we[*] dom_mem_re[*] dom_mem_wdata[*]
    dom_rep_shift[*] dom_rep_update[*] dom_rep_si[*] dom_repair_done[*]
}]

set tck_inputs  [get_ports {jtag_tms jtag_tdi}]
set tck_outputs [get_ports {jtag_tdo jtag_tdo_en}]

set clk_async_inputs [get_ports {
    por_n rst_n key_on key_off abort_req dom_iso_ack[*] dom_rst_ack[*]
    dom_pwr_on[*] fuse_shadow_valid
}]
set tck_async_inputs [get_ports trst_n]

set clk_port_max [expr {$port_share * $clk_period}]
set tck_port_max [expr {$port_share * $tck_period}]

# Minimum delays, fast corner. Every port meets a flop of the chip on the same
# clock tree. An input is launched no earlier than that flop's clock insertion
# delay plus its clock to output time, and an output must hold until the far
# flop's insertion delay plus its hold time, so the output minimum is negative.
# The insertion delays are the smallest clock latencies of this block's own
# tree at the fast corner, from the layout of make pnr (about 195 ps on clk at
# the leaves, 392 to 402 ps at the slow corner, and about 55 ps on tck), taken
# a little lower for the skew between the far flop and this block's flops.
# One value serves both corners, so hold repair at the slow corner still pads
# inputs by the difference of the two latencies. The flop times are the
# smallest clock to QN delay and the largest hold time of the library's flops.
set clk_tree_min   180
set tck_tree_min   50
set flop_clk_to_q  32
set flop_hold      32

set clk_input_min  [expr {$clk_tree_min + $flop_clk_to_q}]
set clk_output_min [expr {-($clk_tree_min + $flop_hold)}]
set tck_input_min  [expr {$tck_tree_min + $flop_clk_to_q}]
set tck_output_min [expr {-($tck_tree_min + $flop_hold)}]

# Synchronous ports
set_input_delay  -clock clk -max $clk_port_max   $clk_inputs
set_input_delay  -clock clk -min $clk_input_min  $clk_inputs
set_output_delay -clock clk -max $clk_port_max   $clk_outputs
set_output_delay -clock clk -min $clk_output_min $clk_outputs

set_input_delay  -clock tck -max $tck_port_max   $tck_inputs
set_input_delay  -clock tck -min $tck_input_min  $tck_inputs
set_output_delay -clock tck -max $tck_port_max   $tck_outputs
set_output_delay -clock tck -min $tck_output_min $tck_outputs

# Asynchronous inputs get delays as well, so that every port is constrained
set_input_delay  -clock clk -max $clk_port_max   $clk_async_inputs
set_input_delay  -clock clk -min $clk_input_min  $clk_async_inputs
set_input_delay  -clock tck -max $tck_port_max   $tck_async_inputs
set_input_delay  -clock tck -min $tck_input_min  $tck_async_inputs

# ----------------------------------------------------------------------------
# Asynchronous inputs
# ----------------------------------------------------------------------------

# key_on, key_off and abort_req are levels from other clock domains. They are
# read only by the first flop of the trigger synchronizer (u_trigger_sync).
set_false_path -from [get_ports {key_on key_off abort_req}]

# The isolation and reset acknowledges come from the domain's own handshake
# logic with no timing relation to clk. Each is read only by the first flop of
# the acknowledge synchronizer in its isolation unit (u_ack_sync).
set_false_path -from [get_ports {dom_iso_ack[*] dom_rst_ack[*]}]

# Domain power status changes at any time. It is read only by the first flop
# of the power synchronizer in each domain cluster (u_pwr_sync).
set_false_path -from [get_ports {dom_pwr_on[*]}]

# Fuse shadow valid comes from the fuse controller. It is read only by the
# first flop of its synchronizer (u_fuse_sync).
set_false_path -from [get_ports fuse_shadow_valid]

# rst_n and por_n assert asynchronously by design. Their release reaches the
# controller and cluster flops only through the reset synchronizers
# (u_ctrl_rst_sync, u_cluster_rst), whose first flops are cleared directly.
# The isolation unit's flops that por_n clears hold their reset values for at
# least two cycles after release, because their updates wait for keep_en_q and
# ctrl_run_q, which only rise through u_run_sync. The unlock unit's failure
# count, also cleared by por_n, changes only on a failed attempt, so never
# before its engine reset is released. The scheduler's read port flops and
# beat count, cleared by por_n, change only after a handshake or once the
# controller reset has passed the scheduler's synchronizer (u_run_rst), so
# four cycles after release.
# The TAP sees the release of por_n only through its tck reset synchronizer
# (u_por_tck_sync).
set_false_path -from [get_ports {por_n rst_n}]

# trst_n clears the TAP controller directly, as IEEE 1149.1 expects. Its
# release needs no timing because TMS is held high around it, which keeps the
# controller in Test-Logic-Reset. Every other reader is a reset synchronizer
# on tck or clk (u_tck_rst_sync, u_tap_rst_clk).
set_false_path -from [get_ports trst_n]
