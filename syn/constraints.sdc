# ============================================================================
# constraints.sdc : clock and port timing
# ============================================================================

# Times are in ps, the unit of the ASAP7 libraries. 2600 ps is 384 MHz.
set clock_period 2600
set clock_port   clk_i

# Port budgets, as shares of the period
set input_max  [expr {0.40 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

# ============================================================================
# Clock
# ============================================================================

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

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

# rst_ni is released by the chip's reset synchronizer, whose timing to the
# block's flops is closed at the chip level once the reset tree is built.
# Unbuffered before placement, its fan-out would otherwise set the period.
set_false_path -from [get_ports rst_ni]

# test_en_i only opens the clock gates for scan and is held at 0 in function.
set test_ports [get_ports -quiet test_en_i]
if {[llength $test_ports] > 0} {
  set_case_analysis 0 $test_ports
}
