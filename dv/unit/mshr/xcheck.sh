#!/bin/bash
# gate-level reset check of the unit netlist: every flop and RAM row starts at X, and every
# valid and reservation must be known a few cycles after reset with the inputs idle
set -eu
cd "$(dirname "$0")/../../.."
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
netlist=${1:-build/usyn/results/asap7/cht_mshr/base/1_2_yosys.v}
[ -f "$netlist" ] || { echo "no netlist at $netlist, synthesize the unit first" >&2; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
work=build/mshr/xcheck
mkdir -p $work
python3 dv/unit/mshr/xcheck.py "$netlist" $work/tb_xcheck.v
iverilog -g2012 -s tb_xcheck -o $work/xcheck.vvp $work/tb_xcheck.v dv/gls/fake*.v "$netlist" \
  $(ls $cells/*RVT*.v) $cells/empty.v
vvp -n $work/xcheck.vvp | tee $work/xcheck.log
grep -qx PASS $work/xcheck.log
