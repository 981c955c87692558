# Post-synthesis timing and power of lfa_top at one corner

set corner $::env(LFA_CORNER)
set reports $::env(LFA_REPORTS)
set path_count 10

sta::set_thread_count 2
foreach lib $::env(LFA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(LFA_NETLIST)
link_design lfa_top
read_sdc $::env(LFA_SDC)

# The synchronised reset reaches every flop unbuffered before placement, so its
# recovery and removal figures mean nothing yet and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# Paths that start at the reset synchroniser are not timed before placement. Its
# output reaches every flop and clock-gate enable with no buffer tree yet, so its
# delay here is tens of nanoseconds and hides every other path. The tree is built
# at placement, where these paths are timed.
set_false_path -from [get_cells u_rst_sync*]

# Size
set cells [get_cells *]
set macros {}
foreach cell $cells {
  if {[string match fake* [get_property [get_property $cell liberty_cell] name]]} {
    lappend macros $cell
  }
}
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}
set flops [llength [all_registers -cells]]
set out [open $reports/$corner-size.rpt w]
puts $out "corner $corner"
puts $out "cells [llength $cells]"
puts $out "flops $flops"
puts $out "macros [llength $macros]"
puts $out [format "area %.2f" $area]
foreach cell $macros {
  puts $out "macro [get_full_name $cell] [get_property [get_property $cell liberty_cell] name]"
}
close $out

# Slack summary
set slack_file $reports/$corner-slack.rpt
set out [open $slack_file w]
puts $out "corner $corner"
puts $out "setup_violators [sta::endpoint_violation_count max]"
puts $out "hold_violators [sta::endpoint_violation_count min]"
close $out
report_worst_slack -max -digits 1 >> $slack_file
report_tns -max -digits 1 >> $slack_file
report_worst_slack -min -digits 1 >> $slack_file
report_tns -min -digits 1 >> $slack_file

# Worst paths
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -format summary > $reports/$corner-setup-summary.rpt
report_checks -path_delay min -group_path_count $path_count -endpoint_path_count 1 \
  -format summary > $reports/$corner-hold-summary.rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout capacitance slew} \
  -digits 1 > $reports/$corner-setup-paths.rpt
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -digits 1 \
  > $reports/$corner-hold-paths.rpt

# Power at each activity
foreach {load vcd} $::env(LFA_ACTIVITY) {
  read_vcd -scope $::env(LFA_VCD_SCOPE) $vcd
  report_activity_annotation > $reports/$corner-activity-$load.rpt
  report_power > $reports/$corner-power-$load.rpt
}
