#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
for tool in yosys openroad sta python3; do
  command -v $tool >/dev/null || { echo "$tool not found" >&2; exit 1; }
done

summary=$root/build/syn/summary.txt
mkdir -p "$root/build/syn"
: > "$summary"
status=0

builds=${CHT_SYN_BUILDS:-"pnr default"}
for build in $builds; do
  case $build in
    default) defines="" limit="" ;;
    pnr) defines="-D CHT_CAPACITY_KIB=256" limit=40000 ;;
    *) echo "unknown build $build" >&2; exit 1 ;;
  esac
  work=$root/build/syn/$build
  mkdir -p "$work"

  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    CHT_ROOT="$root" CHT_BUILD="$build" CHT_SYN_DEFINES="$defines" NUM_CORES="${NUM_CORES:-4}" synth
  netlist=$work/results/asap7/cht_llc_$build/base/1_2_yosys.v
  stat=$work/reports/asap7/cht_llc_$build/base/synth_stat.txt
  [ -f "$netlist" ] || { echo "no netlist for $build" >&2; exit 1; }
  [ -f "$stat" ] || { echo "no cell report for $build" >&2; exit 1; }

  # buffering
  CHT_NETLIST=$netlist CHT_BUFFERED=$work/buffered.v CHT_REPORT=$work/buffer.rpt \
    openroad -no_init -exit syn/buffer.tcl > "$work/buffer.log" 2>&1 ||
    { tail -20 "$work/buffer.log"; echo "buffering failed for $build" >&2; exit 1; }

  # timing before and after buffering
  for step in synthesis buffered; do
    if [ $step = synthesis ]; then timed=$netlist; else timed=$work/buffered.v; fi
    rm -f "$work/sta_$step.rpt"
    CHT_NETLIST=$timed CHT_REPORT=$work/sta_$step.rpt sta -no_init -exit syn/sta.tcl > "$work/sta_$step.log" 2>&1 ||
      { tail -20 "$work/sta_$step.log"; echo "timing failed for $build after $step" >&2; exit 1; }
  done

  python3 syn/summary.py --build "$build" --stat "$stat" --buffer "$work/buffer.rpt" \
    --timing "$work/sta_synthesis.rpt" "$work/sta_buffered.rpt" ${limit:+--limit $limit} \
    | tee -a "$summary" || status=1
done
exit $status
