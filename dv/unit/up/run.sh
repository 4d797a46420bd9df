#!/bin/bash
# sanity test of the upstream port and grant order of its arbiter; pass a define set as the first argument
cd "$(dirname "$0")/../../.." || exit 1
defs=${1:-}
up=${UP_RTL:-rtl}
tag=$(echo "x$defs$UP_TAG" | tr -c 'A-Za-z0-9\n' '_')
out=build/up/sim$tag
mkdir -p build/up
rm -rf "$out"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -Irtl $defs \
  rtl/cht_pkg.sv rtl/cht_fifo.sv rtl/cht_ram_1r1w.sv $up/cht_up_check.sv $up/cht_up_guard.sv $up/cht_up_queue.sv $up/cht_up_order.sv $up/cht_up_wdb.sv \
  $up/cht_up_admit.sv $up/cht_up_rsp.sv $up/cht_up_port.sv dv/unit/up/tb_up_port.sv \
  --top-module tb_up_port --Mdir "$out" -o tb_up_port >"$out.build.log" 2>&1 || { tail -30 "$out.build.log"; echo "FAIL build"; exit 1; }
"$out/tb_up_port" +verilator+seed+${SEED:-1} | tee "$out.log"
grep -q '^PASS' "$out.log" && ! grep -q -E 'Assertion failed|%Error' "$out.log" || exit 1
# grant order of the admission arbiter
bash dv/unit/up/run_admit.sh "$defs"
