# Post-synthesis timing, or power at one activity, of lfa_top at one corner

set corner $::env(LFA_CORNER)
set reports $::env(LFA_REPORTS)
set step $::env(LFA_STEP)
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

# The same unbuffered net gives a slew of about 18 ns, which the false path does not
# stop. It passes through every gate the reset feeds (clock-gate enables hold the
# clock open during reset) and inflates the setup time of the next flop or gate. We
# set the reset tree's load pins to the library's maximum transition (320 ps), the
# bound that design repair keeps once the tree is built.
proc reset_tree_pins {} {
  set pins {}
  set frontier [get_nets -of_objects [get_pins -of_objects [get_cells u_rst_sync*] \
    -filter "direction==output"]]
  while {[llength $frontier] > 0} {
    set next {}
    foreach net $frontier {
      foreach pin [get_pins -of_objects $net -filter "direction==input"] {
        lappend pins $pin
        set cell [get_cells -of_objects $pin]
        set name [get_property [get_property $cell liberty_cell] name]
        if {[string match BUF* $name] || [string match INV* $name]} {
          lappend next [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==output"]]
        }
      }
    }
    set frontier $next
  }
  return $pins
}
set reset_pins [reset_tree_pins]
if {[llength $reset_pins] == 0} {
  puts "timing.tcl: no load pin found on the reset synchroniser output"
  exit 1
}
set_assigned_transition 320 $reset_pins

proc fail {message} {
  puts "timing.tcl: $message"
  exit 1
}

proc is_macro {cell} {
  return [string match fake* [get_property [get_property $cell liberty_cell] name]]
}

# OpenSTA counts the clocked macros among the registers, so they are left out here
proc flop_cells {} {
  set flops {}
  foreach cell [all_registers -edge_triggered -cells] {
    if {![is_macro $cell]} {
      lappend flops $cell
    }
  }
  return $flops
}

if {$step eq "timing"} {
  # Size
  set cells [get_cells *]
  set macros {}
  set area 0.0
  foreach cell $cells {
    if {[is_macro $cell]} {
      lappend macros $cell
    }
    set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
  }
  set out [open $reports/$corner-size.rpt w]
  puts $out "corner $corner"
  puts $out "cells [llength $cells]"
  puts $out "flops [llength [flop_cells]]"
  puts $out "latches [llength [all_registers -level_sensitive -cells]]"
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
  report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $reports/$corner-setup-paths.rpt
  report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -digits 1 \
    > $reports/$corner-hold-paths.rpt
} elseif {$step eq "power"} {
  set load $::env(LFA_LOAD)
  set minimum $::env(LFA_ANNOTATED_MIN)
  read_vcd -scope lfa_top $::env(LFA_VCD)

  # Annotation
  # Pins that the VCD leaves out take OpenSTA's propagated activity. A flop output
  # without VCD activity means the names did not match, so the share of flop outputs
  # read from the VCD must reach the minimum before any power figure is written.
  set activity_file $reports/$corner-activity-$load.rpt
  report_activity_annotation > $activity_file
  set flop_outputs 0
  set from_vcd 0
  set missing {}
  foreach cell [flop_cells] {
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      incr flop_outputs
      if {[lindex [get_property $pin activity] 2] eq "vcd"} {
        incr from_vcd
      } else {
        lappend missing [get_full_name $pin]
      }
    }
  }
  if {$flop_outputs == 0} {
    fail "no flop output found"
  }
  set share [expr {100.0 * $from_vcd / $flop_outputs}]
  set out [open $activity_file a]
  puts $out "flop_outputs $flop_outputs"
  puts $out "flop_outputs_vcd $from_vcd"
  puts $out [format "flop_outputs_annotated %.2f %%" $share]
  puts $out "flop_outputs_minimum $minimum %"
  foreach pin [lrange [lsort $missing] 0 99] {
    puts $out "no_vcd $pin"
  }
  close $out
  puts [format "%s %s: %d of %d flop outputs (%.2f%%) annotated from the VCD" \
    $corner $load $from_vcd $flop_outputs $share]
  if {$share < $minimum} {
    fail "only $from_vcd of $flop_outputs flop outputs have VCD activity, under $minimum%"
  }

  report_power -digits 4 > $reports/$corner-power-$load.rpt
} else {
  fail "unknown step $step"
}
