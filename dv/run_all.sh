#!/bin/bash
# make test: hash check, unit benches, top-level tests of every build, measured targets
set -u
cd "$(dirname "$0")/.." || exit 1
jobs=${JOBS:-$(nproc)}
configs="default r1 r2 r8 small"
summary=build/test_summary.txt
previous=build/test_times.txt
built=build/builds.done
mkdir -p build/logs

# without a previous run only the longest steps have a time, and the others follow them
order=$previous
unknown=100000
if [ ! -f "$order" ]; then
  order=dv/step_times.txt
  unknown=0
fi

# the harness is built with coverage so that make coverage reads these runs
export COVERAGE=${COVERAGE:-1}
coverage=$PWD/build/coverage/data
rm -rf "$coverage"
mkdir -p "$coverage"
touch "$coverage/started"

# builds, benches and tests take their job slots from one pool, the caller's when it shares one
if [ -z "${CHT_SLOTS:-}" ]; then
  export CHT_SLOTS=$PWD/build/slots
  rm -f "$CHT_SLOTS"
  mkfifo "$CHT_SLOTS" || exit 1
  exec 3<>"$CHT_SLOTS"
  printf "%${jobs}s" '' | tr ' ' + >&3
fi

# every build in one make that takes its compile jobs from the pool, the design verilated once per build
rm -f "$built"
dv/slot.sh --make make -s -k -f dv/tb.mk builds > "$summary"
touch "$built"
for config in $configs; do
  grep -q " build:$config " "$summary" || echo "FAIL build:$config (not run)" >> "$summary"
done

# steps, the longest of the previous run first so that the last ones finish together; a test does not
# check its build again
{
  echo "hash python3 dv/hash/check_hash.py --build build/hash"
  echo "unit:up dv/unit/up/run.sh"
  echo "unit:tag make -C dv/unit/tag run"
  echo "unit:mshr make -C dv/unit/mshr regress"
  echo "unit:dp dv/unit/dp/run.sh"
  echo "unit:salt dv/unit/salt/run.sh"
  for config in $configs; do
    grep -q "^PASS build:$config " "$summary" || continue
    for t in $(dv/test_list.sh "$config"); do
      mkdir -p "$coverage/$config/$t"
      echo "$config:$t env CHT_BUILT=1 CHT_COVERAGE_DIR=$coverage/$config/$t dv/run_tests.sh $config $t"
    done
  done
} | awk -v times="$order" -v unknown="$unknown" '
  BEGIN { while ((getline line < times) > 0) { split(line, f, " "); seconds[f[1]] = f[2] } }
  { print (($1 in seconds) ? seconds[$1] : unknown) "\t" $0 }' |
  sort -t$'\t' -k1,1nr | cut -f2- |
  xargs -P "$jobs" -L 1 dv/slot.sh dv/step.sh >> "$summary"

# step times for the next run
sed -n 's/^[A-Z]* \([^ ]*\) .*[( ]\([0-9][0-9]*\) s)$/\1 \2/p' "$summary" > "$previous"

sort "$summary"
echo
awk '{print $1}' "$summary" | sort | uniq -c
! grep -q "^FAIL" "$summary"
