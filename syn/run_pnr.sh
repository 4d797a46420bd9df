#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

units=${*:-${CHT_PNR_UNITS:-cht_salt_mgr cht_apb_regs cht_tag_pipe cht_data_path cht_up_port cht_mshr}}
parallel=${CHT_PNR_PARALLEL:-2}
cores=${NUM_CORES:-3}

layout() {
  local unit=$1
  local work=$root/build/pnr/$unit
  rm -rf "$work"
  mkdir -p "$work/source"

  # lay out a copy, so that edits made during the run do not reach it
  cp -r rtl syn "$work/source/"
  cp build/pnr/unit_ports.tcl "$work/source/syn/pnr/unit_ports.tcl"
  {
    git rev-parse --short HEAD
    for folder in rtl syn; do
      git status --porcelain "$folder" | grep -q . && echo "$folder modified"
    done
  } > "$work/commit.txt" || true

  local status=0
  /usr/bin/time -o "$work/time.txt" -f "elapsed %e s peak %M KB" \
    timeout "${CHT_PNR_TIMEOUT:-8h}" \
    make -C "$FLOW_HOME" DESIGN_CONFIG="$work/source/syn/pnr/config.mk" WORK_HOME="$work" \
      CHT_ROOT="$work/source" CHT_UNIT="$unit" NUM_CORES="$cores" finish \
    > "$work/flow.log" 2>&1 || status=$?
  python3 syn/pnr/check_layout.py "$work" "$unit" "$status" > "$work/check.txt"
}

# every layout reads the port classes generated here, copied into its sources
unset CHT_UNIT_PORTS
mkdir -p build/pnr
python3 syn/pnr/unit_ports.py build/pnr/unit_ports.tcl

for unit in $units; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n || true
  done
  layout "$unit" &
done
wait || true

for unit in $units; do
  head -n 1 "build/pnr/$unit/check.txt" 2>/dev/null | grep . || echo "$unit FAIL no check result"
done | tee build/pnr/summary.txt
! grep -qv "^[a-z_]* PASS" build/pnr/summary.txt
