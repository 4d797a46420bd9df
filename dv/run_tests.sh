#!/bin/sh
# usage: dv/run_tests.sh <config> [test...]
set -u
config=${1:-default}
[ $# -gt 0 ] && shift
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/tb_$config

# make test builds every harness first and says so with CHT_BUILT
if [ "${CHT_BUILT:-0}" != 1 ]; then
  make -s -f "$root/dv/tb.mk" CONFIG="$config" EXCLUDE_TESTS="${EXCLUDE_TESTS:-}" build || {
    echo "FAIL build ($config)"
    exit 1
  }
fi

tests="$*"
if [ -z "$tests" ]; then
  tests="smoke apb_regs model_selfcheck illegal exclusive rd_error wb_error reset_first_cycle reset_short reset_mid_traffic
    reset_mshrs_busy same_id_domains id_order same_line_domains dirty_in_wb evict_full_write nonalloc_write_read
    race race_evict disjoint_masks trng_zero random_hot random_stress random_errors random_errors_second_seed random_config random_rekey random"
fi
case $config in
  default) scale=${SCALE:-1} ;;
  *) scale=${SCALE:-0.3} ;;
esac
seed=${SEED:-1}

mkdir -p "$build/logs"
failed=0
for t in $tests; do
  log=$build/logs/$t.log
  if timeout 900 "$build/Vtb" --seed "$seed" --scale "$scale" "$t" > "$log" 2>&1; then
    echo "PASS $t"
  else
    echo "FAIL $t ($log)"
    failed=$((failed + 1))
  fi
done
[ $failed -eq 0 ] || { echo "$failed failed ($config)"; exit 1; }
