#!/bin/bash
# make test: hash check, unit benches, top-level tests of every build, measured targets
set -u
cd "$(dirname "$0")/.." || exit 1
jobs=${JOBS:-$(nproc)}
configs="default r1 r2 r8 small"
summary=build/test_summary.txt
previous=build/test_times.txt
mkdir -p build/logs

# the harness is built with coverage so that make coverage reads these runs
export COVERAGE=${COVERAGE:-1}
coverage=$PWD/build/coverage/data
rm -rf "$coverage"
mkdir -p "$coverage"
touch "$coverage/started"

# every build under one job limit, the design verilated once per build
make -s -k -j "$jobs" -f dv/tb.mk builds > "$summary"
for config in $configs; do
  grep -q " build:$config " "$summary" || echo "FAIL build:$config (not run)" >> "$summary"
done

# steps, the longest of the previous run first so that the last ones finish together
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
      mkdir -p "$coverage/$config/$t"
      echo "$config:$t env CHT_COVERAGE_DIR=$coverage/$config/$t dv/run_tests.sh $config $t"
    done
  done
} | awk -v times="$previous" '
  BEGIN { while ((getline line < times) > 0) { split(line, f, " "); seconds[f[1]] = f[2] } }
  { print (($1 in seconds) ? seconds[$1] : 100000) "\t" $0 }' |
  sort -t$'\t' -k1,1nr | cut -f2- |
  xargs -P "$jobs" -L 1 dv/step.sh >> "$summary"

# step times for the next run
sed -n 's/^[A-Z]* \([^ ]*\) .*[( ]\([0-9][0-9]*\) s)$/\1 \2/p' "$summary" > "$previous"

sort "$summary"
echo
awk '{print $1}' "$summary" | sort | uniq -c
! grep -q "^FAIL" "$summary"
