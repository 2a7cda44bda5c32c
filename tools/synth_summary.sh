#!/usr/bin/env bash
# =============================================================================
# synth_summary.sh: table of unit and block figures from gatesyn and laypnr
# reports, and the pass rule of make synth
# =============================================================================
# Usage: synth_summary.sh [-b BLOCK_DIR] [-t TOP_PART_DIR] UNIT_DIR..
# Each UNIT_DIR holds the reports of a unit's synthesis and, in repair/, the
# figures of its buffered netlist; TOP_PART_DIR those of the top's own build,
# whose cell report gives the copies of each unit; BLOCK_DIR the reports of
# the block timed over the buffered netlists. The script fails, with a line
# for each reason, when a unit has no reports, when the layout estimate of a
# unit or of the top's own part (FLOW-040) misses the clock or can't be read,
# when the block was not timed or its worst slack is negative or can't be
# read, and when the block's cells or macros differ from the sum of its parts.
set -uo pipefail

block_dir=
top_part_dir=
while getopts b:t: option; do
  case $option in
    b) block_dir=$OPTARG ;;
    t) top_part_dir=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

failures=()
fail() {
  failures+=("$1")
}

# figure FILE PATTERN FIELD: FIELD of the first line of FILE that starts with PATTERN
figure() {
  awk -v pattern="^$2" -v field="$3" '$0 ~ pattern { print $field; found = 1; exit }
    END { exit !found }' "$1" 2> /dev/null
}

# number TEXT: TEXT if it is a number
number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]] && echo "$1"
}

# estimate SUMMARY: the slack of gatesyn's layout estimate (FLOW-040) in ps,
# negative for a miss
estimate() {
  sed -nE -e 's/.*\[FLOW-040\].* is met with ([0-9.]+) ps to spare.*/\1/p' \
    -e 's/.*\[FLOW-040\].* is missed by ([0-9.]+) ps.*/-\1/p' "$1" 2> /dev/null | head -n 1 | grep .
}

# negative VALUE: true if VALUE is below zero
negative() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}

# macros CELLS_REPORT: count and bits of the RAM macros, named <kind>_<words>x<bits>
macros() {
  awk '$3 ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$/ {
         split($3, name, "_"); split(name[2], shape, "x")
         count += $1; bits += $1 * shape[1] * shape[2]
       }
       END { printf "%d %d\n", count, bits }' "$1"
}

# instances CELLS_REPORT NAME: the count of cells named NAME in a cell report
instances() {
  awk -v name="$2" '$3 == name { count += $1 } END { print count + 0 }' "$1"
}

row() {
  printf '%-12s %6s %10s %8s %12s %9s %13s %7s %7s %11s\n' "$@"
}

# report NAME COPIES DIR [UNIT_CELLS]: one row; sets cells, buffers, count
# and bits, or empties cells. UNIT_CELLS, for the top's own part, is the
# count of unit instances that its cells include.
report() {
  local name=$1 copies=$2 dir=$3 boxes=${4:-0} area wns tns est
  cells=
  buffers=0
  if cells=$(figure "$dir/results.rpt" cells 2) && area=$(figure "$dir/results.rpt" area 2) \
    && wns=$(figure "$dir/timing.rpt" 'worst slack' 3) && tns=$(figure "$dir/timing.rpt" tns 2) \
    && [ -s "$dir/cells.rpt" ]; then
    cells=$((cells - boxes))
    read -r count bits < <(macros "$dir/cells.rpt")
    if [ "$name" = block ]; then
      est=-
      buffers=-
      number "$wns" > /dev/null || { fail "the block's worst slack can't be read ($dir/timing.rpt)"; wns="?"; }
    else
      if ! est=$(estimate "$dir/summary.txt"); then
        fail "$name: no layout estimate (FLOW-040) in $dir/summary.txt"
        est="?"
      elif negative "$est"; then
        fail "$name: the layout estimate misses the clock by ${est#-} ps"
      fi
      if added=$(figure "$dir/repair/repair.rpt" port_buffers 2) \
        && repaired=$(figure "$dir/repair/repair.rpt" repair_buffers 2); then
        buffers=$((added + repaired))
      else
        fail "$name: no buffered netlist ($dir/repair/repair.rpt)"
        buffers="?"
      fi
    fi
    row "$name" "$copies" "$cells" "$buffers" "$area" "$wns" "$tns" "$est" "$count" "$bits"
  else
    cells=
    row "$name" "$copies" "not built" - - - - - - -
    fail "$name: no reports in $dir"
  fi
}

top_cells=${top_part_dir:+$top_part_dir/cells.rpt}
total_cells=0
total_macros=0
total_bits=0
unit_instances=0

row unit copies cells buffers area wns_ps tns_ps est_ps macros macro_bits
for dir in "$@"; do
  if [ -n "$top_cells" ] && [ -s "$top_cells" ]; then
    copies=$(instances "$top_cells" "$(basename "$dir")")
    unit_instances=$((unit_instances + copies))
  fi
done
dirs=("$@")
[ -z "$top_part_dir" ] || dirs=("$top_part_dir" "$@")
for dir in "${dirs[@]}"; do
  name=$(basename "$dir")
  copies=-
  if [ "$dir" = "$top_part_dir" ]; then
    name=hd_top_own
    copies=1
    report "$name" "$copies" "$dir" "$unit_instances"
    # the top's own netlist, less the units' instances, is what was buffered
    if [ -n "$cells" ] && before=$(figure "$dir/repair/repair.rpt" cells_before 2) \
      && [ "$before" -ne "$cells" ]; then
      fail "hd_top_own: the buffered netlist started from $before cells, not $cells"
    fi
  else
    if [ -n "$top_cells" ] && [ -s "$top_cells" ]; then
      copies=$(instances "$top_cells" "$name")
      [ "$copies" -gt 0 ] || fail "$name has no instance in $top_cells"
    fi
    report "$name" "$copies" "$dir"
  fi
  if [ -n "$cells" ] && [ "$copies" != - ] && [ "$buffers" != "?" ]; then
    total_cells=$((total_cells + copies * (cells + buffers)))
    total_macros=$((total_macros + copies * count))
    total_bits=$((total_bits + copies * bits))
  fi
done

if [ -z "$block_dir" ]; then
  fail "the block was not timed"
else
  report block 1 "$block_dir"
  if [ -n "$cells" ]; then
    row "sum of parts" - "$total_cells" - - - - - "$total_macros" "$total_bits"
    # The flat block holds exactly the cells and macros of its buffered parts
    if [ "$cells" -ne "$total_cells" ] || [ "$count" -ne "$total_macros" ] || [ "$bits" -ne "$total_bits" ]; then
      fail "the block's cells or macros differ from the sum of its parts"
    fi
    wns=$(figure "$block_dir/timing.rpt" 'worst slack' 3)
    if number "$wns" > /dev/null && negative "$wns"; then
      fail "the block misses the clock by ${wns#-} ps after the layout's buffering (timing.rpt, failing.rpt)"
    fi
  fi
fi

echo
if [ ${#failures[@]} -eq 0 ]; then
  echo "PASS: every unit's layout estimate and the buffered block meet the clock, and the block is the sum of its parts"
  exit 0
fi
for failure in "${failures[@]}"; do
  echo "FAIL: $failure"
done
exit 1
