# ============================================================================
# signoff.tcl : per-unit sign-off figures after the final report
# ============================================================================

# Runs after the final report, on the routed design with its extracted
# parasitics and propagated clocks. Setup is read at the slow corner and
# hold at the fast corner, each on its own, because the flow's own worst
# slack mixes the corners.

set signoff_file $::env(REPORTS_DIR)/signoff.txt
set signoff_paths $::env(REPORTS_DIR)/signoff_paths.rpt

proc signoff_slack {path_delay corner} {
  set ends [find_timing_paths -path_delay $path_delay -corner $corner \
              -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return none
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

proc signoff_violations {path_delay corner} {
  set count 0
  foreach end [find_timing_paths -path_delay $path_delay -corner $corner \
                 -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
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
puts $out "setup_slack_WC [signoff_slack max WC]"
puts $out "setup_violations_WC [signoff_violations max WC]"
puts $out "hold_slack_BC [signoff_slack min BC]"
puts $out "hold_violations_BC [signoff_violations min BC]"
close $out

# Worst paths of each check
report_checks -path_delay max -corner WC -group_path_count 10 -format end > $signoff_paths
report_checks -path_delay min -corner BC -group_path_count 10 -format end >> $signoff_paths
report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout cap slew} \
  >> $signoff_paths
report_checks -path_delay min -corner BC -group_path_count 3 >> $signoff_paths
