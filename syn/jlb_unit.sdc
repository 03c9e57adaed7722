# ============================================================================
# jlb_unit.sdc
# Timing constraints of a unit synthesized alone
# ============================================================================

# Times are in ps, the unit of the ASAP7 libraries. DESIGN_NAME names the unit,
# as in the layout flow. Every port meets a register or a port of the block, so
# it gets the same share of the period as a port of jlb_top.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set unit         $::env(DESIGN_NAME)
set clk_period   2222
set tck_period   20000
set port_share   0.30

create_clock -name clk -period $clk_period [get_ports clk]

# Only the unlock unit has the JTAG clock. Its crossings are bounded to one clk
# period and not checked for hold, as in the top constraints, because the
# bundled data of the handshake crossing must reach dst_data_q within the
# synchronizer's latency of two destination cycles.
set tck_port [get_ports -quiet tck]
if {[llength $tck_port] > 0} {
    create_clock -name tck -period $tck_period $tck_port
    set cdc_max_delay $clk_period
    set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] $cdc_max_delay
    set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] $cdc_max_delay
    set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
    set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
}

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set clk_input_names  {}
set tck_input_names  {}
set clk_output_names {}
set tck_output_names {}

foreach port [all_inputs -no_clocks] {
    set name [get_name $port]
    if {[string match jtag_* $name] || $name eq "trst_n"} {
        lappend tck_input_names $name
    } else {
        lappend clk_input_names $name
    }
}
foreach port [all_outputs] {
    set name [get_name $port]
    if {[string match jtag_* $name]} {
        lappend tck_output_names $name
    } else {
        lappend clk_output_names $name
    }
}

set clk_port_max [expr {$port_share * $clk_period}]
set tck_port_max [expr {$port_share * $tck_period}]

# Minimum delays, as in the top constraints. A unit's ports meet flops of the
# neighbouring units or of the chip on the same clock tree. An input is
# launched no earlier than the smallest insertion delay plus the clock to QN
# time. An output must hold until the largest insertion delay plus the hold
# time, so it is taken against the clock arrival at a register of the unit,
# propagated at each corner, plus the spread of the leaf latencies and the
# largest hold time of the library's flops. The figures are those of jlb_top.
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

set_input_delay  -clock clk -max $clk_port_max   [get_ports $clk_input_names]
set_input_delay  -clock clk -min $clk_input_min  [get_ports $clk_input_names]
set_output_delay -clock clk -max $clk_port_max   [get_ports $clk_output_names]
set_output_delay -clock clk -min $clk_output_min -reference_pin $clk_reference \
    [get_ports $clk_output_names]

if {[llength $tck_input_names] > 0} {
    set_input_delay  -clock tck -max $tck_port_max   [get_ports $tck_input_names]
    set_input_delay  -clock tck -min $tck_input_min  [get_ports $tck_input_names]
}
if {[llength $tck_output_names] > 0} {
    set_output_delay -clock tck -max $tck_port_max   [get_ports $tck_output_names]
    set tck_reference [lindex [all_registers -rise_clock tck -edge_triggered -clock_pins] 0]
    set_output_delay -clock tck -min $tck_output_min -reference_pin $tck_reference \
        [get_ports $tck_output_names]
}

# ----------------------------------------------------------------------------
# Port environment and design rules
# ----------------------------------------------------------------------------

# Drivers, loads and limits as in the top constraints, with a neighbouring
# unit in place of the chip
set input_driver   BUFx2_ASAP7_75t_R
set clock_driver   BUFx4_ASAP7_75t_R
set output_load    20

set_driving_cell -lib_cell $input_driver -pin Y [all_inputs -no_clocks]
set_driving_cell -lib_cell $clock_driver -pin Y [get_ports clk]
if {[llength $tck_port] > 0} {
    set_driving_cell -lib_cell $clock_driver -pin Y $tck_port
}
set_load $output_load [all_outputs]

set_max_transition 320 [current_design]
set_max_fanout     32  [current_design]

# ----------------------------------------------------------------------------
# Asynchronous inputs
# ----------------------------------------------------------------------------

# Only the inputs that a unit synchronizes itself are listed. The resets and
# triggers of the other units are released or synchronized at the top, so they
# are timed like any other input.
#   jlb_domain  por_n goes to the isolation unit (see jlb_iso). The domain
#               power and handshakes are read only by the first flops of
#               u_pwr_sync and of the isolation unit's u_ack_sync.
#   jlb_iso     por_n clears flops whose updates wait for keep_en_q and
#               ctrl_run_q, which only rise through u_run_sync. The
#               acknowledges are read only by the first flops of u_ack_sync.
#   jlb_auth    rst_n is read only by u_engine_rst_sync. por_n clears that
#               synchronizer and the failure count, which changes only on a
#               failed attempt, so never before the engine reset is released.
#               The TAP sees the release of por_n only through
#               u_por_tck_sync.
#               trst_n clears the TAP controller directly, as IEEE 1149.1
#               expects, and TMS is held high around its release, which keeps
#               the controller in Test-Logic-Reset.
set unit_async_inputs [dict create \
    jlb_domain {por_n dom_pwr_on_async dom_iso_ack dom_rst_ack} \
    jlb_iso    {por_n dom_iso_ack dom_rst_ack} \
    jlb_auth   {por_n rst_n trst_n}]

if {[dict exists $unit_async_inputs $unit]} {
    set_false_path -from [get_ports [dict get $unit_async_inputs $unit]]
}
