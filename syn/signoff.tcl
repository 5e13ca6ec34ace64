# ============================================================================
# signoff.tcl : per-unit sign-off figures after the final report
# ============================================================================

# Runs after the final report, on the routed design with its extracted
# parasitics and propagated clocks. Setup and recovery are read at the slow
# corner, hold and removal at the fast corner, each on its own, because the
# flow's own worst slack mixes the corners.

set signoff_file $::env(REPORTS_DIR)/signoff.txt
set signoff_paths $::env(REPORTS_DIR)/signoff_paths.rpt

# Recovery and removal fall in the asynchronous path group, which is read on
# its own, so that setup and hold count the register and port checks only.
proc signoff_ends {path_delay corner async count args} {
  set ends {}
  foreach end [find_timing_paths -path_delay $path_delay -corner $corner \
                 -group_path_count $count -endpoint_path_count 1 -sort_by_slack {*}$args] {
    if {([$end path_group] eq "asynchronous") == $async} {
      lappend ends $end
    }
  }
  return $ends
}

proc signoff_slack {path_delay corner async} {
  set ends [signoff_ends $path_delay $corner $async 1]
  if {[llength $ends] == 0} {
    return none
  }
  set worst [lindex $ends 0]
  foreach end $ends {
    if {[$end slack] < [$worst slack]} {
      set worst $end
    }
  }
  return [sta::format_time [$worst slack] 1]
}

proc signoff_violations {path_delay corner async} {
  set count 0
  foreach end [signoff_ends $path_delay $corner $async 100000 -slack_max 0] {
    if {[$end slack] < 0} {
      incr count
    }
  }
  return $count
}

# Cells, macros and area
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $signoff_file w]
puts $out "unit $::env(DESIGN_NAME)"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"
puts $out "setup_slack_WC [signoff_slack max WC 0]"
puts $out "setup_violations_WC [signoff_violations max WC 0]"
puts $out "hold_slack_BC [signoff_slack min BC 0]"
puts $out "hold_violations_BC [signoff_violations min BC 0]"
puts $out "recovery_slack_WC [signoff_slack max WC 1]"
puts $out "recovery_violations_WC [signoff_violations max WC 1]"
puts $out "removal_slack_BC [signoff_slack min BC 1]"
puts $out "removal_violations_BC [signoff_violations min BC 1]"
close $out

# Worst paths of each check
report_checks -path_delay max -corner WC -group_path_count 10 -format end > $signoff_paths
report_checks -path_delay min -corner BC -group_path_count 10 -format end >> $signoff_paths
report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout cap slew} \
  >> $signoff_paths
report_checks -path_delay min -corner BC -group_path_count 3 >> $signoff_paths
report_checks -path_delay max -corner WC -path_group asynchronous >> $signoff_paths
report_checks -path_delay min -corner BC -path_group asynchronous >> $signoff_paths
