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

# Minimum delays. Every port meets a flop of the chip on the same clock tree as
# this block's flops. An input is launched no earlier than the smallest
# insertion delay of that tree plus the flop's clock to QN time. The smallest
# latency is that of the fast corner, so one value is safe at both corners.
# An output must hold until the largest insertion delay plus the far flop's
# hold time, and both grow at the slow corner. The output minimum is therefore
# taken against the clock arrival at a register of this block's own tree
# (the reference pin), which the layout propagates at each corner. The lag of
# the latest leaf behind the reference is added, and so is the largest hold
# time of the library's flops at either corner. The sign-off check fails when
# a leaf lags the reference by more than the figure below.
# Synthesis times with ideal clocks, where the reference is the clock edge.
#   clk_tree_min     smallest clk leaf latency at the fast corner, less margin
#   tck_tree_min     the same for tck
#   clk_leaf_spread  largest lag of a clk leaf behind the reference register
#                    at either corner
#   tck_leaf_spread  the same for tck
#   flop_clk_to_q    smallest clock to QN time, fast corner
#   flop_hold        largest hold time, slow corner (DFFASRHQNx1)
set clk_tree_min     180
set tck_tree_min     50
set clk_leaf_spread  60
set tck_leaf_spread  20
set flop_clk_to_q    32
set flop_hold        74

set clk_input_min  [expr {$clk_tree_min + $flop_clk_to_q}]
set clk_output_min [expr {-($clk_leaf_spread + $flop_hold)}]
set tck_input_min  [expr {$tck_tree_min + $flop_clk_to_q}]
set tck_output_min [expr {-($tck_leaf_spread + $flop_hold)}]

set clk_reference [lindex [all_registers -rise_clock clk -edge_triggered -clock_pins] 0]
set tck_reference [lindex [all_registers -rise_clock tck -edge_triggered -clock_pins] 0]

# Synchronous ports
set_input_delay  -clock clk -max $clk_port_max   $clk_inputs
set_input_delay  -clock clk -min $clk_input_min  $clk_inputs
set_output_delay -clock clk -max $clk_port_max   $clk_outputs
set_output_delay -clock clk -min $clk_output_min -reference_pin $clk_reference $clk_outputs

set_input_delay  -clock tck -max $tck_port_max   $tck_inputs
set_input_delay  -clock tck -min $tck_input_min  $tck_inputs
set_output_delay -clock tck -max $tck_port_max   $tck_outputs
set_output_delay -clock tck -min $tck_output_min -reference_pin $tck_reference $tck_outputs

# Asynchronous inputs get delays as well, so that every port is constrained
set_input_delay  -clock clk -max $clk_port_max   $clk_async_inputs
set_input_delay  -clock clk -min $clk_input_min  $clk_async_inputs
set_input_delay  -clock tck -max $tck_port_max   $tck_async_inputs
set_input_delay  -clock tck -min $tck_input_min  $tck_async_inputs

# ----------------------------------------------------------------------------
# Port environment and design rules
# ----------------------------------------------------------------------------

# A flop or buffer of the chip drives each input and a buffer of the chip's
# clock tree each clock. Each output drives a chip route of about 110 um and
# a flop input, 20 fF at the flow's signal wire capacitance of 0.173 fF/um.
set input_driver   BUFx2_ASAP7_75t_R
set clock_driver   BUFx4_ASAP7_75t_R
set output_load    20

set_driving_cell -lib_cell $input_driver -pin Y [all_inputs -no_clocks]
set_driving_cell -lib_cell $clock_driver -pin Y [get_ports {clk tck}]
set_load $output_load [all_outputs]

# The libraries limit slew to 320 ps at cell inputs. The same limit at the
# ports covers the chip side of every output. The libraries give no fan-out
# limit, so 32 is set, which keeps a net's flop inputs (about 0.5 fF each)
# and wire well inside the 92 fF that the smallest buffer may drive.
set_max_transition 320 [current_design]
set_max_fanout     32  [current_design]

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
