# =============================================================================
# measure.tcl: slack by corner and routing state of the final design
# =============================================================================
# Runs after the final report, with the extracted parasitics read. Each line
# of 6_measure.rpt holds a name and a value, in picoseconds for times.

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------
# The worst slack of a check at a corner, and the sum of its negative slacks
# over endpoints. A corner with no timed endpoint gives no line, which the
# check after the flow counts as a failure.
proc measure_slack {handle corner check delay} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return
  }

  set total 0.0
  set violators 0
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr violators
    }
  }

  puts $handle [format "%-24s %.1f" "${corner}_${check}_wns_ps" $worst]
  puts $handle [format "%-24s %.1f" "${corner}_${check}_tns_ps" $total]
  puts $handle [format "%-24s %d" "${corner}_${check}_violators" $violators]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is counted as unrouted. Nets
# whose pins touch directly need no wire and are left to the router's own
# check.
proc count_unrouted {block} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  return $unrouted
}

set block  [ord::get_db_block]
set handle [open $::env(REPORTS_DIR)/6_measure.rpt w]

foreach corner $::env(CORNERS) {
  measure_slack $handle $corner setup max
  measure_slack $handle $corner hold min
}

puts $handle [format "%-24s %d" signal_nets_unrouted [count_unrouted $block]]
puts $handle [format "%-24s %d" design_routed [expr {[design_is_routed] ? 1 : 0}]]
# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fill, decap and tap cells are left out of the cell count and the area.
set units        [expr {double([$block getDbUnitsPerMicron])}]
set physical     [find_physical_only_masters]
set cells        0
set cell_area    0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / ($units * $units)}]
}
set core_area [expr {[[$block getCoreArea] area] / ($units * $units)}]

puts $handle [format "%-24s %d" cells $cells]
puts $handle [format "%-24s %.1f" cell_area_um2 $cell_area]
puts $handle [format "%-24s %.1f" core_area_um2 $core_area]
puts $handle [format "%-24s %.1f" utilization_pct [expr {100.0 * $cell_area / $core_area}]]
close $handle
