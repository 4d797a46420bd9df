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
  netlist=$(ls "$work"/results/asap7/cht_llc_"$build"/base/1_synth.v "$work"/results/asap7/cht_llc_"$build"/base/1_2_yosys.v 2>/dev/null | head -n 1)
  [ -n "$netlist" ] || { echo "no netlist for $build" >&2; exit 1; }
  CHT_NETLIST=$netlist CHT_REPORT=$work/sta.rpt sta -no_init -exit syn/sta.tcl | tee "$work/sta.log"
  grep -q "^worst_slack" "$work/sta.rpt" || { echo "timing report incomplete for $build" >&2; exit 1; }
  stat=$(ls "$work"/reports/asap7/cht_llc_"$build"/base/synth_stat.txt 2>/dev/null | head -n 1)
  [ -n "$stat" ] || { echo "no cell report for $build" >&2; exit 1; }
  cells=$(grep -m1 -E "Number of cells|cells$" "$stat" | grep -oE "[0-9]+" | head -n 1)
  [ -n "$cells" ] || { echo "cell count not found for $build" >&2; exit 1; }
  echo "$build cells $cells $(cat "$work/sta.rpt")" | tee -a "$root/build/syn/summary.txt"
done
