#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
for tool in iverilog vvp yosys python3; do
  command -v $tool >/dev/null || { echo "$tool not found" >&2; exit 1; }
done

netlist=${CHT_GLS_NETLIST:-build/syn/pnr/results/asap7/cht_llc_pnr/base/1_2_yosys.v}
[ -f "$netlist" ] || { echo "no netlist at $netlist, run make synth first" >&2; exit 1; }
platform=$FLOW_HOME/platforms/asap7
cells=$platform/verilog/stdcell
work=${CHT_GLS_TRACE_WORK:-build/gls/trace}
mkdir -p $work
export TMPDIR=/tmp

# connectivity with the cell and macro pin directions from the liberty files
libs=$(ls $platform/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_*.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_*.lib)
macros=$(ls dv/gls/fake*.v | xargs -n 1 basename | sed "s|\.v$|.lib|;s|^|$platform/lib/NLDM/|")
reads=$(for lib in $libs $macros; do echo -n "read_liberty -lib $lib; "; done)
if [ ! $work/netlist.json -nt "$netlist" ] ||
  [ "$(cat $work/netlist.path 2>/dev/null)" != "$(realpath "$netlist")" ]; then
  yosys -q -l $work/json.log -p "$reads read_verilog $netlist; hierarchy -top cht_llc; write_json $work/netlist.json"
  realpath "$netlist" > $work/netlist.path
fi

mask=()
if [ -n "${CHT_GLS_MASK:-}" ]; then
  mask=(--mask "$CHT_GLS_MASK" --mask-include $work/trace_mask.svh)
fi
python3 dv/gls/xtrace.py --json $work/netlist.json --dump-include $work/trace_dump.svh "${mask[@]}"

# flops start at X through the project's model, so that masked registers can be set
other_cells=$(ls $cells/*RVT*.v | grep -v SEQ_RVT)
iverilog -g2012 -s cht_gls_tb -o $work/trace.vvp -DCHT_GLS_TRACE ${CHT_GLS_MASK:+-DCHT_GLS_MASK} -I $work \
  dv/gls/cht_gls_tb.sv dv/gls/fake*.v dv/gls/DFFHQx4_ASAP7_75t_R.v $other_cells "$netlist" $cells/empty.v \
  > $work/compile.log 2>&1 || { tail -20 $work/compile.log; echo "trace: compile failed" >&2; exit 1; }
rc=0
timeout "${CHT_GLS_TIMEOUT:-1800}" vvp -n $work/trace.vvp +dump=$work/trace.vcd +random_ops=0 \
  > $work/sim.log 2>&1 || rc=$?
[ $rc -ne 124 ] || { echo "trace: simulation ran past its time limit" >&2; exit 1; }
grep -E '^(FAIL|stopped|init done|[0-9]+ cycles)' $work/sim.log | head -5 || true

python3 dv/gls/xtrace.py --json $work/netlist.json --vcd $work/trace.vcd --source-root "$FLOW_HOME" \
  | tee $work/report.txt
