#!/bin/bash
# make test: hash check, unit benches, top-level tests of every build, measured targets
set -u
cd "$(dirname "$0")/.." || exit 1
jobs=${JOBS:-$(nproc)}
configs="default r1 r2 r8 small"
mkdir -p build/logs
summary=build/test_summary.txt

# the design is verilated once per build, in parallel
printf '%s\n' $configs | xargs -P "$jobs" -I{} dv/step.sh "build:{}" make -s -f dv/tb.mk CONFIG={} build > "$summary"

{
  echo "hash python3 dv/hash/check_hash.py --build build/hash"
  echo "unit:up dv/unit/up/run.sh"
  echo "unit:tag make -C dv/unit/tag run"
  echo "unit:mshr make -C dv/unit/mshr regress"
  echo "unit:dp dv/unit/dp/run.sh"
  echo "unit:salt dv/unit/salt/run.sh"
  for config in $configs; do
    [ -x "build/tb_$config/Vtb" ] || continue
    for t in $(dv/test_list.sh "$config"); do
      echo "$config:$t dv/run_tests.sh $config $t"
    done
  done
} | xargs -P "$jobs" -L 1 dv/step.sh >> "$summary"

sort "$summary"
echo
awk '{print $1}' "$summary" | sort | uniq -c
! grep -q "^FAIL" "$summary"
