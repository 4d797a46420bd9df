#!/bin/bash
# grant order test of the admission arbiter; pass a define set as the first argument
cd "$(dirname "$0")/../../.." || exit 1
defs=${1:-}
up=${UP_RTL:-rtl}
tag=$(echo "x$defs$UP_TAG" | tr -c 'A-Za-z0-9\n' '_')
out=build/up/admit$tag
rm -rf "$out"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -Irtl $defs \
  rtl/cht_pkg.sv $up/cht_up_admit.sv dv/unit/up/tb_up_admit.sv \
  --top-module tb_up_admit --Mdir "$out" -o tb_up_admit >"$out.build.log" 2>&1 || { tail -30 "$out.build.log"; echo "FAIL build"; exit 1; }
"$out/tb_up_admit" | tee "$out.log"
grep -q '^PASS' "$out.log" && ! grep -q -E 'Assertion failed|%Error' "$out.log"
