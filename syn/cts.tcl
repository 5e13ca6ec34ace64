# ============================================================================
# cts.tcl : reset timing from the clock tree on
# ============================================================================

# rst_ni is buffered by now, so its false path is taken out here. The clock
# tree step writes the constraints without it, and every later step and the
# sign-off time recovery and removal against the port's input delays.
set reset_port [get_ports rst_ni]
unset_path_exceptions -from $reset_port

if {[llength [find_timing_paths -from $reset_port -path_delay max -group_path_count 1]] == 0} {
  error "cts.tcl: rst_ni reaches no recovery check after its false path was lifted"
}
