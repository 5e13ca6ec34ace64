# ============================================================================
# constraints.sdc : clock and port timing
# ============================================================================

# Times are in ps, the unit of the ASAP7 libraries. 2600 ps is 384 MHz.
set clock_period      2600
set clock_port        clk_i
set clock_uncertainty 50

# Setup budgets, as shares of the period
set input_max  [expr {0.40 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]

# Hold budgets. The clocks of two units may arrive up to unit_skew apart at
# their clk_i pins, because the unit clock gates sit in the top. An output
# is held until -output_min plus the uncertainty after its own unit's edge,
# which covers input_min after the edge of a neighbour whose clock is up to
# unit_skew later.
set unit_skew  50
set input_min  78
set output_min [expr {-($input_min + $unit_skew - $clock_uncertainty)}]

# ============================================================================
# Clock
# ============================================================================

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty $clock_uncertainty [get_clocks core_clk]

# ============================================================================
# Ports
# ============================================================================

set_input_delay  -max $input_max  -clock core_clk [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock core_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================

# rst_ni has no buffer tree before placement, and its unbuffered fan-out
# would set the period in synthesis and placement. The false path is lifted
# before the clock tree is built (cts.tcl), so recovery and removal are timed
# from the port's input delays in every later step and in sign-off.
set_false_path -from [get_ports rst_ni]

# test_en_i only opens the clock gates for scan and is held at 0 in function.
set test_ports [get_ports -quiet test_en_i]
if {[llength $test_ports] > 0} {
  set_case_analysis 0 $test_ports
}
