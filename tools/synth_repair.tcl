# =============================================================================
# synth_repair.tcl: laypnr script that buffers one synthesized netlist as the
# layout's design repair would, without placement
# =============================================================================
# The make include sets the environment: REPAIR_TOP, REPAIR_NETLIST (the
# gatesyn netlist), REPAIR_SDC, REPAIR_LEFS (technology first), REPAIR_LIBS,
# REPAIR_DONT_USE and REPAIR_OUT, the folder of the buffered netlist
# (REPAIR_TOP.v) and its figures (repair.rpt), and optionally REPAIR_PORTS,
# the options of buffer_ports (-inputs).
#
# gatesyn leaves the buffers of high fan-out nets to the layout, so a netlist
# linked as written drives such nets from one cell. Here the layout tool adds
# what its flow adds before and in its first repair: a buffer at each port
# (buffer_ports, at the start of global placement) and buffers and sizes for
# the slew, capacitance and fan-out limits of the libraries (repair_design,
# after placement in the flow). No cell is placed here, so repair_design
# plans all nets (-pre_placement), with no wires, and no timing repair runs.

set top     $::env(REPAIR_TOP)
set out_dir $::env(REPAIR_OUT)
set ports   {}
if {[info exists ::env(REPAIR_PORTS)]} {
  set ports $::env(REPAIR_PORTS)
}

foreach lef $::env(REPAIR_LEFS) {
  read_lef $lef
}
foreach lib $::env(REPAIR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(REPAIR_NETLIST)
link_design $top
read_sdc $::env(REPAIR_SDC)
set_dont_use $::env(REPAIR_DONT_USE)

set cells_before [sta::network_leaf_instance_count]
buffer_ports {*}$ports
set cells_ported [sta::network_leaf_instance_count]
repair_design -pre_placement
set cells_after [sta::network_leaf_instance_count]

write_verilog $out_dir/$top.v

set report [open $out_dir/repair.rpt w]
puts $report "cells_before $cells_before"
puts $report "port_buffers [expr {$cells_ported - $cells_before}]"
puts $report "repair_buffers [expr {$cells_after - $cells_ported}]"
puts $report "cells_after $cells_after"
close $report
