# ============================================================================
# synth.tcl : gatesyn synthesis with the layout estimate report
# ============================================================================
# Arguments: TOP OUT_DIR DESIGN_F LIBS_TXT SDC THREADS [NAME=VALUE ...]

lassign $argv top out design_f libs_txt sdc threads
set params [lrange $argv 6 end]

# Liberty files in the order of libs.txt, slow-corner cells before macros
set fh [open $libs_txt]
foreach word [split [read $fh]] {
  if {$word ne "" && $word ne "--lib"} {
    read_liberty $word
  }
}
close $fh

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

# Source list: include folders and files, with HN_ROOT expanded
set includes {}
set files {}
set fh [open $design_f]
foreach line [split [read $fh] "\n"] {
  set line [string trim [string map [list {${HN_ROOT}} $::env(HN_ROOT)] $line]]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } else {
    lappend files $line
  }
}
close $fh

set options {}
foreach param $params {
  lappend options -parameter $param
}
read_rtl -top $top {*}$includes {*}$options {*}$files
read_sdc $sdc
set_thread_count $threads

synthesize -stages $out/stages
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_verilog $out/$top.v
