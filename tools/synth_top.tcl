# =============================================================================
# synth_top.tcl: gatesyn script that times the block over unit netlists
# =============================================================================
# The make include sets the environment: SYNTH_TOP, SYNTH_NETLISTS (the top's
# own netlist and one for each unit), SYNTH_SDC, SYNTH_LIBS, SYNTH_OUT and
# SYNTH_THREADS.

set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)

set_thread_count $::env(SYNTH_THREADS)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
# The netlists hold library cells only, so the block is linked as written and
# timed without a new build. Each instance of a unit is flattened into the
# block, and the paths between units are timed like any other.
read_verilog {*}$::env(SYNTH_NETLISTS)
link_design -as_written $top
read_sdc $::env(SYNTH_SDC)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_worst_slack -max -digits 1 > $out_dir/timing.rpt
report_tns -max -digits 1 >> $out_dir/timing.rpt
report_checks -path_count 20 -format end >> $out_dir/timing.rpt
report_checks -path_count 3 -digits 1 >> $out_dir/timing.rpt
report_checks -path_count 2000 -slack_max 0 -format end > $out_dir/failing.rpt

# The worst paths by where they start, so that one kind of path, such as
# those from the reset input, does not hide the others. These reports only
# select paths; every path stays timed.
proc heading {file text} {
  set handle [open $file a]
  puts $handle $text
  close $handle
}
set other_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
file delete $out_dir/starts.rpt
heading $out_dir/starts.rpt "paths from registers"
report_checks -from [all_registers] -path_count 20 -format end -digits 1 >> $out_dir/starts.rpt
report_checks -from [all_registers] -path_count 1 -digits 1 >> $out_dir/starts.rpt
heading $out_dir/starts.rpt "paths from rst_n"
report_checks -from [get_ports rst_n] -path_count 20 -format end -digits 1 >> $out_dir/starts.rpt
heading $out_dir/starts.rpt "paths from the other inputs"
report_checks -from $other_inputs -path_count 20 -format end -digits 1 >> $out_dir/starts.rpt
report_checks -from $other_inputs -path_count 1 -digits 1 >> $out_dir/starts.rpt
