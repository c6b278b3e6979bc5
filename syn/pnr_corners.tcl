# one line per corner and check, then the net, cell and macro counts
set report [open $::env(REPORTS_DIR)/6_bgl_corners.rpt w]

# SLACK PER CORNER
# Recovery and removal of the reset are in the setup and hold figures.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -corner $corner \
      -path_delay $delay -group_path_count 1 -sort_by_slack] 0]
    if { $path == "" } {
      puts $report "slack $corner $check none"
      continue
    }
    puts $report [format "slack %s %s %.1f %s %s" $corner $check \
      [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# NETS AND INSTANCES
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted_nets
  }
}
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP} } {
    incr cells
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted_nets"
puts $report "cells $cells"
puts $report "macros $macros"
close $report
