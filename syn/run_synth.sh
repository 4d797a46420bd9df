#!/usr/bin/env bash
# synthesize the default and the layout build with the OpenROAD flow, then time both with OpenSTA
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

builds=${CHT_SYN_BUILDS:-"pnr default"}
for build in $builds; do
  case $build in
    default) defines="" ;;
    pnr) defines="-D CHT_CAPACITY_KIB=256" ;;
    *) echo "unknown build $build" >&2; exit 1 ;;
  esac
  work=$root/build/syn/$build
  mkdir -p "$work"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    CHT_ROOT="$root" CHT_BUILD="$build" CHT_SYN_DEFINES="$defines" NUM_CORES="${NUM_CORES:-4}" synth
  netlist=$work/results/asap7/cht_llc_$build/base/1_2_yosys.v
  [ -f "$netlist" ] || { echo "no netlist for $build" >&2; exit 1; }
  CHT_NETLIST=$netlist CHT_REPORT=$work/sta.rpt sta -no_init -exit syn/sta.tcl | tee "$work/sta.log"
  grep -q "^worst_slack" "$work/sta.rpt" || { echo "timing report incomplete for $build" >&2; exit 1; }
  stat=$work/reports/asap7/cht_llc_$build/base/synth_stat.txt
  [ -f "$stat" ] || { echo "no cell report for $build" >&2; exit 1; }
  # standard cells of the whole hierarchy, macros excluded
  cells=$(awk '/=== design hierarchy ===/ {h = 1} h && / cells$/ {print $1; exit}' "$stat")
  macros=$(awk '/=== design hierarchy ===/ {h = 1} h && / cells$/ {c = 1} c && / fake(ram|regfile)/ {n += $1} /Chip area for top/ {c = 0} END {print n + 0}' "$stat")
  [ -n "$cells" ] || { echo "cell count not found for $build" >&2; exit 1; }
  echo "$build cells $((cells - macros)) macros $macros $(tr '\n' ' ' < "$work/sta.rpt")" | tee -a "$root/build/syn/summary.txt"
done
