#!/bin/bash
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${CHT_BUILD:-$root/build/salt}
mkdir -p "$out"
cd "$root"
status=0

run() {
  local name=$1 defines=$2 tag=$3
  shift 3
  local dir=$out/$name$tag
  rm -rf "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -Irtl $defines \
      --top-module "$name" --Mdir "$dir" -o sim rtl/cht_pkg.sv "$@" </dev/null >"$dir.build.log" 2>&1; then
    echo "FAIL $name$tag: build, see $dir.build.log"
    status=1
    return
  fi
  if ! "$dir/sim" +verilator+seed+${SEED:-1} </dev/null >"$dir.log" 2>&1; then
    echo "FAIL $name$tag: simulation, see $dir.log"
    status=1
    return
  fi
  if grep -q "^PASS" "$dir.log" && ! grep -q -E "ERROR|FAIL|Assertion failed|%Error" "$dir.log"; then
    echo "$(grep '^PASS' "$dir.log") (${tag#_})"
  else
    echo "FAIL $name$tag, see $dir.log"
    grep -m 5 -E "ERROR|FAIL|Assertion|%Error" "$dir.log"
    status=1
  fi
}

if [ -n "${BUILDS:-}" ]; then
  read -r -a builds <<<"$BUILDS"
else
  builds=("default|" "r1|+define+CHT_R=1" "r2|+define+CHT_R=2" "r8|+define+CHT_R=8"
    "small|+define+CHT_WAYS=8+CHT_MSHRS=16+CHT_DOMAINS=4" "pnr|+define+CHT_CAPACITY_KIB=256")
fi
for build in "${builds[@]}"; do
  tag="_${build%%|*}"
  defines=${build#*|}
  run tb_dom_alloc "$defines" "$tag" rtl/cht_dom_alloc.sv dv/unit/salt/tb_dom_alloc.sv
  run tb_salt_mgr "$defines" "$tag" rtl/cht_hash.sv rtl/cht_salt_walker.sv rtl/cht_salt_mgr.sv \
    dv/unit/salt/tb_salt_mgr.sv
  run tb_apb_regs "$defines" "$tag" rtl/cht_apb_regs.sv dv/unit/salt/tb_apb_regs.sv
done

exit $status
