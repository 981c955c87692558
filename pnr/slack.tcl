# Cell counts, unrouted nets and the worst setup and hold slack at each corner, for pnr/report.py

set lfa_file [open $::env(REPORTS_DIR)/lfa_slack_${lfa_stage}.rpt w]
puts $lfa_file "stage $lfa_stage"

# Cells by kind
set lfa_cells 0
set lfa_macros 0
set lfa_physical 0
foreach inst [[ord::get_db_block] getInsts] {
  set kind [[$inst getMaster] getType]
  if { $kind == "BLOCK" } {
    incr lfa_macros
  } elseif { [string match "CORE_*" $kind] || [string match "ENDCAP*" $kind] } {
    incr lfa_physical
  } else {
    incr lfa_cells
  }
}
puts $lfa_file "cells $lfa_cells macros $lfa_macros physical $lfa_physical"

# Signal nets with two or more pins and no wire
if { $lfa_stage == "6_final" } {
  set lfa_unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] != "SIGNAL" } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr lfa_unrouted
    }
  }
  puts $lfa_file "unrouted $lfa_unrouted"
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    # The slack is read before the next search, which frees the paths of the last one
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if { $path == "" } {
      puts $lfa_file "$corner $delay none"
      continue
    }
    set slack [sta::format_time [$path slack] 2]
    set endpoint [get_full_name [$path pin]]
    set failing [llength [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]]
    puts $lfa_file "$corner $delay slack $slack failing $failing endpoint $endpoint"
  }
}
close $lfa_file
