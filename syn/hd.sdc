# =============================================================================
# hd.sdc: timing constraints for the block and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.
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

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Each neighbour drives an input through a BUFx4 and receives an output on the
# input of a BUFx4. The driving cell names no library, so every corner takes
# its own. The loads are the BUFx4 input pin of the RVT SS library (setup at
# the slow corner) and of the RVT FF library (hold at the fast corner).
set port_buffer         BUFx4_ASAP7_75t_R
set port_load_slow      0.511
set port_load_fast      0.582

set_driving_cell -lib_cell $port_buffer -pin Y [all_inputs]
set_load -max $port_load_slow [all_outputs]
set_load -min $port_load_fast [all_outputs]
