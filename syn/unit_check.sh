#!/usr/bin/env bash
# usage: syn/unit_check.sh UNIT [WORK]
# Synthesizes one unit of the 256 KiB build from syn/pnr/config.mk (the layout's own synthesis)
# and times it against syn/pnr/unit.sdc before placement: a quick check of the cell budget and of
# the unit's port budgets before a layout is started. Prints cells and slack; fails when the
# unit is over 40,000 cells, a port lacks a minimum or maximum delay, an endpoint is
# unconstrained or a report is missing. Negative slack is printed, not failed, since wires are
# not yet known.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
unit=${1:?usage: syn/unit_check.sh UNIT [WORK]}
work=$(realpath -m "${2:-$root/build/unit/$unit}")
rm -rf "$work"
mkdir -p "$work"

python3 syn/pnr/unit_ports.py "$work/unit_ports.tcl"
export CHT_UNIT_PORTS=$work/unit_ports.tcl

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$work" \
  CHT_ROOT="$root" CHT_UNIT="$unit" NUM_CORES="${NUM_CORES:-2}" synth > "$work/synth.log" 2>&1 ||
  { tail -20 "$work/synth.log"; echo "synthesis failed for $unit" >&2; exit 1; }
netlist=$work/results/asap7/$unit/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "no netlist for $unit" >&2; exit 1; }

CHT_ROOT=$root CHT_NETLIST=$netlist CHT_UNIT=$unit CHT_REPORT=$work/unit.rpt \
  openroad -no_init -exit syn/unit_sta.tcl > "$work/sta.log" 2>&1 ||
  { tail -20 "$work/sta.log"; echo "timing failed for $unit" >&2; exit 1; }

for key in cells worst_slack worst_hold_slack tns ports_without_delay unconstrained_endpoints; do
  grep -q "^$key " "$work/unit.rpt" || { echo "no $key in $work/unit.rpt" >&2; exit 1; }
done
# worst slack per failing endpoint group (bus indices and register suffixes folded)
sed -n '/^violating endpoints/,$p' "$work/sta.log" |
  awk '$NF == "(VIOLATED)" {name = $1; slack = $(NF - 1); sub(/\[[0-9]+\].*/, "", name); sub(/\$_.*/, "", name)
       if (!(name in worst) || slack < worst[name]) worst[name] = slack; count[name]++}
       END {for (n in worst) printf "  %9.1f ps %6d endpoints  %s\n", worst[n], count[n], n}' |
  sort -n | head -25 > "$work/endpoints.txt"
cells=$(awk '$1 == "cells" {print $2}' "$work/unit.rpt")
echo "$unit: $(tr '\n' ' ' < "$work/unit.rpt")(paths in $work/sta.log)"
cat "$work/endpoints.txt"
[ "$cells" -le 40000 ] || { echo "$unit: $cells cells, over the 40,000 budget" >&2; exit 1; }
for key in ports_without_delay unconstrained_endpoints; do
  count=$(awk -v key=$key '$1 == key {print $2}' "$work/unit.rpt")
  [ "$count" = 0 ] || { echo "$unit: $key $count (listed in $work/sta.log)" >&2; exit 1; }
done
