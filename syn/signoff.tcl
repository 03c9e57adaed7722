# ============================================================================
# signoff.tcl
# Sign-off figures of a routed layout
# ============================================================================

# Sourced by the flow after its final report, with the extracted parasitics
# loaded. Writes signoff.rpt, one figure per line, which the check script reads.

# The flow sources its hooks inside a procedure, so the channel is global
set signoff_file $::env(REPORTS_DIR)/signoff.rpt
set ::signoff_channel [open $signoff_file w]

proc signoff_line {name value} {
    puts $::signoff_channel [format "%-28s %s" $name $value]
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

# Worst slack and failing ends of one corner, setup (max) or hold (min)
proc corner_slack {corner delay} {
    set worst   ""
    set failing 0
    set total   0.0
    set paths [find_timing_paths -path_delay $delay -corner $corner \
                   -group_path_count 100000 -endpoint_path_count 1 -slack_max 0.0]
    foreach path $paths {
        set slack [$path slack]
        if {$slack < 0.0} {
            incr failing
            set total [expr {$total + $slack}]
        }
    }
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
        set slack [$path slack]
        if {$worst eq "" || $slack < $worst} {
            set worst $slack
        }
    }
    if {$worst eq ""} {
        return [list none 0 0.0]
    }
    return [list [sta::format_time $worst 1] $failing [sta::format_time $total 1]]
}

puts $::signoff_channel "section timing"
foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        lassign [corner_slack $corner $delay] worst failing total
        signoff_line "${check}_wns_$corner" $worst
        signoff_line "${check}_tns_$corner" $total
        signoff_line "${check}_failing_$corner" $failing
    }
}

# Clock periods as constrained, so a relaxed clock shows
foreach clock [all_clocks] {
    signoff_line "period_[get_name $clock]" [format "%.1f" [get_property $clock period]]
}

# Earliest and latest leaf latency of each clock at each corner, the figures
# behind the minimum port delays
proc leaf_latency {clock corner} {
    sta::redirect_string_begin
    report_clock_latency -clock $clock -corner $corner -digits 1
    set text [sta::redirect_string_end]
    set edge ""
    foreach line [split $text "\n"] {
        set line [string trim $line]
        if {[string match "* -> *" $line]} {
            set edge $line
        } elseif {$edge eq "rise -> rise"
                  && [regexp {^(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late]} {
            return [list $early $late]
        }
    }
    return [list missing missing]
}

# Earliest clock arrival at the reference register of the minimum output
# delays, the first rising edge register of the clock as in the constraints
proc reference_latency {clock pin corner} {
    if {$pin eq ""} {
        return missing
    }
    sta::redirect_string_begin
    set failed [catch {report_arrival -scene $corner -digits 1 $pin}]
    set text [sta::redirect_string_end]
    if {$failed} {
        return missing
    }
    set clock_name [get_name $clock]
    foreach line [split $text "\n"] {
        if {[regexp "^\\(${clock_name} \\^\\) r (-?\[0-9.\]+):" [string trim $line] -> early]} {
            return $early
        }
    }
    return missing
}

foreach clock [all_clocks] {
    set reference [lindex [all_registers -rise_clock $clock -edge_triggered -clock_pins] 0]
    foreach corner $::env(CORNERS) {
        lassign [leaf_latency $clock $corner] early late
        signoff_line "latency_min_[get_name $clock]_$corner" $early
        signoff_line "latency_max_[get_name $clock]_$corner" $late
        signoff_line "latency_ref_[get_name $clock]_$corner" \
            [reference_latency $clock $reference $corner]
    }
}

# ----------------------------------------------------------------------------
# Electrical limits
# ----------------------------------------------------------------------------

# Pins over the slew (ps), capacitance (fF) and fan-out limits at either
# corner, and the worst slack of each. A slack of none means that no pin has
# the limit, so the count could not fail.
proc limit_slack {slack} {
    if {abs($slack) >= 1e29} {
        return none
    }
    return [format "%.1f" $slack]
}

puts $::signoff_channel "section electrical"
signoff_line max_slew_violations        [sta::max_slew_violation_count]
signoff_line max_slew_slack             [limit_slack [sta::max_slew_check_slack]]
signoff_line max_capacitance_violations [sta::max_capacitance_violation_count]
signoff_line max_capacitance_slack      [limit_slack [sta::max_capacitance_check_slack]]
signoff_line max_fanout_violations      [sta::max_fanout_violation_count]
signoff_line max_fanout_slack           [limit_slack [sta::max_fanout_check_slack]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set block    [ord::get_db_block]
set routed   0
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    } else {
        incr routed
    }
}

puts $::signoff_channel "section routing"
signoff_line nets_routed   $routed
signoff_line nets_unrouted $unrouted

# ----------------------------------------------------------------------------
# Router DRC
# ----------------------------------------------------------------------------

# The router writes one entry per remaining violation
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
puts $::signoff_channel "section drc"
if {[file exists $drc_file]} {
    set drc_channel [open $drc_file r]
    set violations 0
    foreach line [split [read $drc_channel] "\n"] {
        if {[string match "violation type:*" [string trim $line]]} {
            incr violations
        }
    }
    close $drc_channel
    signoff_line drc_violations $violations
} else {
    signoff_line drc_violations missing
}

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

set die  [$block getDieArea]
set unit [$block getDbUnitsPerMicron]
puts $::signoff_channel "section size"
signoff_line instances [llength [$block getInsts]]
signoff_line die_um [format "%.1fx%.1f" \
    [expr {double([$die dx]) / $unit}] [expr {double([$die dy]) / $unit}]]
puts $::signoff_channel "end"
close $::signoff_channel
