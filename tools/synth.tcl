# ============================================================================
# synth.tcl
# Synthesis of one top and its timing reports
# ============================================================================

# Called as: gatesyn tools/synth.tcl TOP FILE_LIST SDC REPORT_DIR THREADS LIBS DONT_USE [STAGES]
# LIBS and DONT_USE are single words holding blank-separated lists. STAGES 1
# writes the inner stages to REPORT_DIR/stages as hints for the equivalence
# check; they do not change the netlist.

lassign $argv top file_list sdc_file report_dir threads libs dont_use stages

set start_time [clock milliseconds]

# ----------------------------------------------------------------------------
# Libraries and settings
# ----------------------------------------------------------------------------

set_thread_count $threads

foreach lib $libs {
    read_liberty $lib
}
set_dont_use -quiet $dont_use

# Registers keep their polarity so the netlist can be proved against the RTL
set_design_rules -same_polarity

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------

set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    lappend sources $line
}
close $list_channel

# Reset inputs of the top, found in its port list
set reset_names {}
foreach source $sources {
    set source_channel [open $source r]
    set text [read $source_channel]
    close $source_channel
    if {[regexp "module\\s+$top\\y(.*?)\\);" $text -> header]} {
        foreach name {por_n rst_n trst_n ep_rst_n} {
            if {[regexp "input\\s+logic\\s+$name\\y" $header]} {
                lappend reset_names $name
            }
        }
    }
}
set_reset_inputs $reset_names

read_rtl -top $top {*}$sources
read_sdc $sdc_file

if {$stages eq "1"} {
    synthesize -stages $report_dir/stages
} else {
    synthesize
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results                                    > $report_dir/results.txt
report_cell_usage -flat                           > $report_dir/cells.txt
report_estimate -path_count 4                     > $report_dir/estimate.txt
report_checks -path_count 20                      > $report_dir/paths.txt
report_checks -path_count 200 -format end         > $report_dir/endpoints.txt
report_checks -path_count 2000 -slack_max 100 -format end > $report_dir/tight.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $report_dir/drv.txt
write_netlist $report_dir/$top.v

# Worst setup slack and paths of each clock, by its capturing edge
set clock_rows {}
foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    set clock_file $report_dir/paths_$clock_name.txt
    report_checks -to [get_clocks $clock_name] -path_count 10 > $clock_file
    set clock_channel [open $clock_file r]
    set text [read $clock_channel]
    close $clock_channel
    if {![regexp {slack (-?[0-9.]+)} $text -> worst]} {
        set worst none
    } else {
        set worst [format %.1f $worst]
    }
    lappend clock_rows [list $clock_name [get_property $clock period] $worst]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set cells     [llength [get_cells *]]
set registers [llength [all_registers -cells]]
set area      0.0
foreach cell [get_cells *] {
    set area [expr {$area + [get_property $cell area]}]
}
set seconds [expr {([clock milliseconds] - $start_time) / 1000.0}]

set summary [open $report_dir/summary.txt w]
puts $summary [format "%-14s %s" top       $top]
puts $summary [format "%-14s %d" cells     $cells]
puts $summary [format "%-14s %d" flops     $registers]
puts $summary [format "%-14s %.1f" area_um2 $area]
foreach row $clock_rows {
    lassign $row clock_name period worst
    puts $summary [format "%-14s %s (period %s ps)" "wns_$clock_name" $worst $period]
}
puts $summary [format "%-14s %.1f" run_s $seconds]
close $summary
