#!/bin/bash
# =============================================================================
# pnr_check.sh: routing and timing checks of one layout
# =============================================================================
# Usage: pnr_check.sh RESULTS_DIR REPORTS_DIR LOG_DIR
# Prints the figures of the layout and one PASS or FAIL line per check. A
# missing report or a figure that can't be read fails its check. Exits 1 if
# any check fails.

results=$1
reports=$2
logs=$3
status=0

fail() {
  echo "FAIL $*"
  status=1
}

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

# -----------------------------------------------------------------------------
# GDS
# -----------------------------------------------------------------------------
if [ -s "$results/6_final.gds" ]; then
  echo "PASS GDS written"
else
  fail "GDS: no $results/6_final.gds"
fi

# -----------------------------------------------------------------------------
# Figures of the final design
# -----------------------------------------------------------------------------
# 6_measure.rpt is written by the flow's final report hook (syn/pnr/measure.tcl)
measure=$reports/6_measure.rpt
figure() {
  awk -v key="$1" '$1 == key { print $2 }' "$measure"
}

if [ ! -s "$measure" ]; then
  fail "timing and routing: no $measure"
else
  for key in cells cell_area_um2 core_area_um2 utilization_pct; do
    value=$(figure $key)
    if is_number "$value"; then
      printf '%-24s %s\n' "$key" "$value"
    else
      fail "figures: no $key in $measure"
    fi
  done

  for corner in WC BC; do
    for check in setup hold; do
      wns=$(figure ${corner}_${check}_wns_ps)
      tns=$(figure ${corner}_${check}_tns_ps)
      violators=$(figure ${corner}_${check}_violators)
      if ! is_number "$wns" || ! is_number "$tns" || ! is_number "$violators"; then
        fail "$check at $corner: no slack in $measure"
        continue
      fi
      printf '%-24s WNS %s ps, TNS %s ps, %s endpoints below zero\n' "$corner $check" "$wns" "$tns" "$violators"
      if awk -v slack="$wns" 'BEGIN { exit !(slack >= 0) }'; then
        echo "PASS $check slack at $corner"
      else
        fail "$check slack at $corner: WNS $wns ps"
      fi
    done
  done

  unrouted=$(figure signal_nets_unrouted)
  routed=$(figure design_routed)
  if ! is_number "$unrouted" || ! is_number "$routed"; then
    fail "routing: no routing state in $measure"
  elif [ "$unrouted" -eq 0 ] && [ "$routed" -eq 1 ]; then
    echo "PASS every net routed"
  else
    fail "routing: $unrouted signal nets without wires, design_is_routed $routed"
  fi
fi

# -----------------------------------------------------------------------------
# Router violations
# -----------------------------------------------------------------------------
# laypnr's detailed_route logs "Number of violations = N" (DRT-0199) after
# each iteration and at its end, and leaves the violations of the end in the
# -output_drc report, which is empty when none is left. The last count must
# be read and be zero, and the report must be empty.
drc_report=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log
violations=$(sed -n 's/.*DRT-0199\].*Number of violations = \([0-9][0-9]*\)\.$/\1/p' "$route_log" 2>/dev/null | tail -n 1)
if [ ! -e "$drc_report" ]; then
  fail "router violations: no $drc_report"
elif ! is_number "$violations"; then
  fail "router violations: no violation count in $route_log"
else
  printf '%-24s %s\n' router_violations "$violations"
  if [ "$violations" -eq 0 ] && [ ! -s "$drc_report" ]; then
    echo "PASS no router violation"
  else
    fail "router violations: $violations at the end of the route ($drc_report)"
  fi
fi

exit $status
