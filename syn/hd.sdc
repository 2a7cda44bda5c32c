# =============================================================================
# hd.sdc: timing constraints for the block and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2353

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The neighbouring blocks register their ports, so each side keeps a fifth of
# the period outside the block for late arrival and a small margin for hold.
set input_max_delay  [expr {0.2 * $clock_period}]
set input_min_delay  30
set output_max_delay [expr {0.2 * $clock_period}]
set output_min_delay 20

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $input_max_delay  $data_inputs
set_input_delay  -clock clk -min $input_min_delay  $data_inputs
set_output_delay -clock clk -max $output_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]
