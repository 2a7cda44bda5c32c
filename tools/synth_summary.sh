#!/usr/bin/env bash
# =============================================================================
# synth_summary.sh: table of unit and block figures from gatesyn reports
# =============================================================================
# Usage: synth_summary.sh [-b BLOCK_DIR] [-t TOP_PART_DIR] UNIT_DIR..
# BLOCK_DIR holds the reports of the block timed over the unit netlists and
# TOP_PART_DIR those of the top's own build, whose netlist gives the copies of
# each unit. A unit without reports is listed as not built, and then, as on
# any unread figure, the script fails.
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

status=0

# figure FILE PATTERN FIELD: FIELD of the first line of FILE that starts with PATTERN
figure() {
  awk -v pattern="^$2" -v field="$3" '$0 ~ pattern { print $field; found = 1; exit }
    END { exit !found }' "$1" 2> /dev/null
}

# macros CELLS_REPORT: count and bits of the RAM macros, named <kind>_<words>x<bits>
macros() {
  awk '$3 ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$/ {
         split($3, name, "_"); split(name[2], shape, "x")
         count += $1; bits += $1 * shape[1] * shape[2]
       }
       END { printf "%d %d\n", count, bits }' "$1"
}

row() {
  printf '%-12s %6s %10s %12s %9s %12s %7s %11s\n' "$@"
}

# report NAME COPIES DIR: one row, and the figures in cells, count and bits
report() {
  local name=$1 copies=$2 dir=$3 area wns tns
  cells=
  if cells=$(figure "$dir/results.rpt" cells 2) && area=$(figure "$dir/results.rpt" area 2) \
    && wns=$(figure "$dir/timing.rpt" 'worst slack' 3) && tns=$(figure "$dir/timing.rpt" tns 2) \
    && [ -s "$dir/cells.rpt" ]; then
    read -r count bits < <(macros "$dir/cells.rpt")
    row "$name" "$copies" "$cells" "$area" "$wns" "$tns" "$count" "$bits"
  else
    cells=
    row "$name" "$copies" "not built" - - - - -
    status=1
  fi
}

top_netlist=${top_part_dir:+$top_part_dir/hd_top.v}
total_cells=0
total_macros=0
total_bits=0

row unit copies cells area wns_ps tns_ps macros macro_bits
dirs=("$@")
[ -z "$top_part_dir" ] || dirs=("$top_part_dir" "$@")
for dir in "${dirs[@]}"; do
  name=$(basename "$dir")
  copies=-
  if [ "$dir" = "$top_part_dir" ]; then
    name=hd_top_own
    copies=1
  elif [ -n "$top_netlist" ] && [ -s "$top_netlist" ]; then
    copies=$(grep -cE "^  $name [\\\\a-z_]" "$top_netlist")
    [ "$copies" -gt 0 ] || { echo "$name has no instance in $top_netlist" >&2; status=1; }
  fi
  report "$name" "$copies" "$dir"
  if [ -n "$cells" ] && [ "$copies" != - ]; then
    total_cells=$((total_cells + copies * cells))
    total_macros=$((total_macros + copies * count))
    total_bits=$((total_bits + copies * bits))
  fi
done

[ -n "$block_dir" ] || { echo "block not timed"; exit 1; }
report block 1 "$block_dir"
[ -n "$cells" ] || exit 1
row "sum of parts" - "$total_cells" - - - "$total_macros" "$total_bits"

# The flat block holds exactly the cells and macros of its parts
if [ "$cells" -ne "$total_cells" ] || [ "$count" -ne "$total_macros" ] || [ "$bits" -ne "$total_bits" ]; then
  echo "the block's cells or macros differ from the sum of its parts"
  status=1
fi
exit $status
