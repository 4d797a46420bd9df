#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
command -v iverilog >/dev/null || { echo "iverilog not found" >&2; exit 1; }
command -v vvp >/dev/null || { echo "vvp not found" >&2; exit 1; }

netlist=${CHT_GLS_NETLIST:-build/syn/pnr/results/asap7/cht_llc_pnr/base/1_2_yosys.v}
[ -f "$netlist" ] || { echo "no netlist at $netlist, run make synth first" >&2; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
limit=${CHT_GLS_TIMEOUT:-1800}
work=build/gls
mkdir -p $work

# xcheck starts every flop and macro row at X with the library models; smoke starts them at random
# values through the project's flop model and runs the same test to the end
run() {
  local name=$1
  shift
  local start
  start=$(date +%s)
  if ! iverilog -g2012 -s cht_gls_tb -o $work/$name.vvp "$@" dv/gls/cht_gls_tb.sv dv/gls/fake*.v \
    "$netlist" $cells/empty.v > $work/$name.compile.log 2>&1; then
    tail -20 $work/$name.compile.log
    echo "$name: compile failed"
    return 1
  fi
  local rc=0
  timeout "$limit" vvp -n $work/$name.vvp > $work/$name.log 2>&1 || rc=$?
  grep -E '^(FAIL|stopped|init done|directed|random|[0-9]+ cycles)' $work/$name.log | head -25 |
    sed "s/^/$name: /" || true
  echo "$name: $(($(date +%s) - start)) s"
  if [ $rc -eq 124 ]; then
    echo "$name: ran past $limit s"
    return 1
  fi
  [ $rc -eq 0 ] && grep -qx PASS $work/$name.log
}

seq_cells=$(ls $cells/*SEQ_RVT*.v)
other_cells=$(ls $cells/*RVT*.v | grep -v SEQ_RVT)
status=0
run xcheck $other_cells $seq_cells > $work/xcheck.out 2>&1 &
xcheck=$!
run smoke -DCHT_GLS_RANDOM_INIT $other_cells dv/gls/DFFHQx4_ASAP7_75t_R.v > $work/smoke.out 2>&1 &
smoke=$!
wait $xcheck || status=1
wait $smoke || status=1
cat $work/xcheck.out $work/smoke.out
if [ $status -ne 0 ]; then
  echo "gate-level X check or smoke test failed, see $work" >&2
  exit 1
fi
echo "gate-level X check and smoke test passed"
