#!/usr/bin/env bash
# =============================================================================
# synth_instances.sh: take the units' instances out of the top's own netlist
# and put them back
# =============================================================================
# Usage: synth_instances.sh out NETLIST OWN INSTANCES UNIT..
#        synth_instances.sh in OWN INSTANCES NETLIST
# The top's own netlist holds the units as instances of modules that it does
# not define, which the layout tool links only as cells of its libraries.
# "out" writes the netlist without the instances of the modules UNIT.. into
# OWN and those instances into INSTANCES; "in" puts the instances back into
# OWN, as the layout tool wrote it again, before its last endmodule, and
# declares each net that they name and OWN no longer declares (a net between
# units alone). The tool keeps the name of a net on its driver when it
# buffers it, so a unit's input joins the driver's side.
set -uo pipefail

case ${1:-} in
  out)
    [ $# -ge 5 ] || { echo "usage: $0 out NETLIST OWN INSTANCES UNIT.." >&2; exit 2; }
    netlist=$2 own=$3 instances=$4
    shift 4
    awk -v units="$*" -v instances="$instances" '
      BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) unit[list[i]] = 1 }
      !inside && ($1 in unit) && $NF == "(" { inside = 1; found++ }
      inside { print > instances; if ($0 ~ /^ *\);$/) inside = 0; next }
      { print }
      END { if (!found || inside) exit 1 }' "$netlist" > "$own"
    ;;
  in)
    [ $# -eq 4 ] || { echo "usage: $0 in OWN INSTANCES NETLIST" >&2; exit 2; }
    own=$2 instances=$3 netlist=$4
    awk -v instances="$instances" '
      FNR == NR {
        if ($1 == "wire" || $1 == "input" || $1 == "output" || $1 == "inout") {
          name = $NF; sub(/;$/, "", name); declared[name] = 1
        }
        if ($1 == "endmodule") last = FNR
        next
      }
      FNR == last {
        while ((getline line < instances) > 0) {
          text = line
          while (match(text, /_[0-9]+_/)) {
            name = substr(text, RSTART, RLENGTH)
            if (!(name in declared)) { print "  wire " name ";"; declared[name] = 1 }
            text = substr(text, RSTART + RLENGTH)
          }
          body = body line "\n"
        }
        printf "%s", body
        placed = 1
      }
      { print }
      END { if (!placed) exit 1 }' "$own" "$own" > "$netlist"
    ;;
  *)
    echo "usage: $0 out|in .." >&2
    exit 2
    ;;
esac
