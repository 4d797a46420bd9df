#!/bin/bash
# run_mutants.sh [ID ...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd -P)
self=$root/dv/mutants/run_mutants.sh
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
results=$root/dv/mutants/results.tsv
work=$root/build/mutants
parallel=${MUTANT_PARALLEL:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}

# keep caller settings out of the benches
unset UP_RTL UP_TAG SEED CONFIG DEFINES REQUESTS PLUSARGS BUILDS CHT_BUILD JOBS MAKEFLAGS MFLAGS MAKELEVEL

# compiler cache, so that a mutant bench compiles only the files that its mutation changes
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros}
fi

# one bench in one copy, exit status 0 pass, 1 fail, 3 no build, 4 time limit, 5 unknown bench
bench() {
  local test=$1 copy=$2 start=$SECONDS
  cd "$copy" || return 1
  case $test in
    unit:up)
      bash dv/unit/up/run.sh
      ;;
    unit:tag)
      # relative paths keep the copy's folder out of the generated code, so that the compiler cache serves every copy
      make -C dv/unit/tag ROOT=../../.. CURDIR=. ../../../build/tag/default/Vtb_cht_tag_pipe || return 3
      make -C dv/unit/tag ROOT=../../.. CURDIR=. run
      ;;
    unit:mshr)
      make -C dv/unit/mshr ../../../build/mshr/default/Vtb_cht_mshr || return 3
      make -C dv/unit/mshr run
      ;;
    unit:dp)
      # the bench stops its simulation after 600 s and reports that as a plain failure
      bash dv/unit/dp/run.sh ""
      local rc=$?
      [ $rc -eq 0 ] && return 0
      ls build/dp/run_default_*.log >/dev/null 2>&1 || return 3
      if ! cat build/dp/run_default_*.log | grep -q -E '^PASS|^FAIL|ERROR|%Error|Assertion' &&
        [ $((SECONDS - start)) -ge 600 ]; then
        return 4
      fi
      return 1
      ;;
    unit:salt)
      BUILDS="default|" bash dv/unit/salt/run.sh
      ;;
    *)
      echo "unknown bench $test"
      return 5
      ;;
  esac
}

if [ "${1:-}" = "--bench" ]; then
  bench "$2" "$3"
  exit $?
fi

# bench under the wall-clock limit, which starts once the bench has a job slot
judge() {
  local test=$1 copy=$2 log=$3 rc
  "$root/dv/slot.sh" timeout -k 30 "$limit" nice -n 10 bash "$self" --bench "$test" "$copy" </dev/null >"$log" 2>&1
  rc=$?
  case $rc in
    0) echo PASS ;;
    3) echo NOBUILD ;;
    4 | 124 | 137) echo TIMEOUT ;;
    5) echo UNKNOWN ;;
    *)
      if grep -q -E '^FAIL build|: build, see' "$log"; then echo NOBUILD; else echo FAIL; fi
      ;;
  esac
}

# the line that best names the failure, from the bench output and the simulation logs
reason() {
  local copy=$1 logs pattern line
  logs=("$copy/bench.log")
  for log in "$copy"/build/*/*.log; do
    case ${log##*/} in
      *build*.log) ;;
      *) [ -f "$log" ] && logs+=("$log") ;;
    esac
  done
  for pattern in 'Assertion failed' '%Fatal|%Error|[Ff]atal' 'ERROR|[Tt]imeout|never|deadlock' '^FAIL'; do
    line=$(grep -h -v -E '^(verilator|c\+\+|g\+\+|make|  -| +\.\.\.)' "${logs[@]}" 2>/dev/null |
      grep -m 1 -E "$pattern")
    if [ -n "$line" ]; then
      echo "${line:0:160}"
      return
    fi
  done
}

# one line of a copied file, exit status 2 when the line no longer holds the old text
mutate() {
  python3 - "$@" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
if number < 1 or number > len(lines) or lines[number - 1].strip() != old.strip():
    sys.exit(2)
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new.strip()
with open(path, "w") as handle:
    handle.write("\n".join(lines))
EOF
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/dv"
  cp -a "$work/source/rtl" "$1/rtl"
  cp -a "$work/source/unit" "$1/dv/unit"

  # the up and mshr benches expect their build folders to exist
  mkdir -p "$1/build/up" "$1/build/tag" "$1/build/mshr" "$1/build/dp" "$1/build/salt"
}

run_mutant() {
  local id=$1 test=$2 file=$3 line=$4 old=$5 new=$6
  local copy=$work/$id start=$SECONDS status
  copy_tree "$copy"
  if ! mutate "$copy/$file" "$line" "$old" "$new"; then
    status=LINE_GONE
    : >"$copy/bench.log"
  else
    case $(judge "$test" "$copy" "$copy/bench.log") in
      PASS) status=SURVIVED ;;
      FAIL) status=KILLED ;;
      NOBUILD) status=NOBUILD ;;
      TIMEOUT) status=TIMEOUT ;;
      *) status=ERROR ;;
    esac
  fi
  printf '%s\t%s\t%s\n' "$status" $((SECONDS - start)) "$(reason "$copy")" >"$copy/status"
}

# wait for a free slot
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
}

# table rows, optionally narrowed to the ids given
mapfile -t rows < <(tail -n +2 "$table" | grep -v '^[[:space:]]*$')
declare -A wanted=()
for id in "$@"; do
  wanted[$id]=1
done
selected=()
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [ $# -eq 0 ] || [ -n "${wanted[$id]:-}" ]; then
    selected+=("$row")
    unset "wanted[$id]"
  fi
done
if [ ${#wanted[@]} -gt 0 ]; then
  echo "not in $table: ${!wanted[*]}"
  exit 2
fi
[ ${#selected[@]} -gt 0 ] || {
  echo "no mutants selected"
  exit 2
}

begin=$SECONDS
mkdir -p "$work"
rm -rf "$work/source"
mkdir -p "$work/source"
cp -a "$root/rtl" "$work/source/rtl"
cp -a "$root/dv/unit" "$work/source/unit"

# control runs on the unmodified copy
declare -A benches=()
for row in "${selected[@]}"; do
  IFS=$'\x1f' read -r _ _ _ _ _ _ _ test <<<"${row//$'\t'/$'\x1f'}"
  benches[$test]=1
done
copy_tree "$work/control"
for test in "${!benches[@]}"; do
  throttle
  (judge "$test" "$work/control" "$work/control/${test#unit:}.log" >"$work/control/${test#unit:}.verdict") &
done
wait
broken=0
for test in $(printf '%s\n' "${!benches[@]}" | sort); do
  verdict=$(cat "$work/control/${test#unit:}.verdict")
  echo "control $test: $verdict"
  if [ "$verdict" != PASS ]; then
    grep -m 3 -E 'Assertion failed|%Error|ERROR|FAIL' "$work/control/${test#unit:}.log"
    echo "  see $work/control/${test#unit:}.log"
    broken=1
  fi
done
if [ $broken -ne 0 ]; then
  echo "control run failed, no mutant was run"
  exit 2
fi

# mutants, the slowest of the previous run first so that the last ones finish together
mapfile -t order < <(for row in "${selected[@]}"; do
  id=${row%%$'\t'*}
  seconds=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' "$results" 2>/dev/null)
  printf '%s\t%s\n' "${seconds:-100000}" "$row"
done | sort -t$'\t' -k1,1nr -s | cut -f2-)
for row in "${order[@]}"; do
  IFS=$'\x1f' read -r id _ _ file line old new test <<<"${row//$'\t'/$'\x1f'}"
  rm -f "$work/$id/status"
  throttle
  run_mutant "$id" "$test" "$file" "$line" "$old" "$new" &
done
wait

# results and summary, at most two survivors may be waived; a survivor proved equivalent is not a waiver
waivers=$root/dv/mutants/waivers.tsv
proved=$root/dv/mutants/proved.tsv
[ "$(grep -vc '^#' "$waivers")" -le 2 ] || { echo "more than two waivers in $waivers" >&2; exit 2; }
declare -A count=()
{
  printf '# generated by "%sbash dv/mutants/run_mutants.sh%s", do not edit\n' "${MUTANT_TABLE:+MUTANT_TABLE=$MUTANT_TABLE }" "${*:+ $*}"
  printf 'id\tstatus\tseconds\n'
} >"$results"
for row in "${selected[@]}"; do
  IFS=$'\x1f' read -r id _ _ file line _ _ test <<<"${row//$'\t'/$'\x1f'}"
  if [ -f "$work/$id/status" ]; then
    IFS=$'\t' read -r status seconds detail <"$work/$id/status"
  else
    status=ERROR seconds=0 detail="no status written"
  fi
  # a waived survivor keeps its status word with the waiver's reason
  if [ "$status" = SURVIVED ] && waiver=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waivers") && [ -n "$waiver" ]; then
    status=WAIVED detail=$waiver
  elif [ "$status" = SURVIVED ] && proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$proved") && [ -n "$proof" ]; then
    status=EQUIVALENT detail=$proof
  fi
  printf '%s\t%s\t%s\n' "$id" "$status" "$seconds" >>"$results"
  count[$status]=$((${count[$status]:-0} + 1))
  printf '%-4s %-9s %5ss  %-10s %s:%s  %s\n' "$id" "$status" "$seconds" "$test" "$file" "$line" "${detail:-}"
done
echo "mutants ${#selected[@]}, wall time $((SECONDS - begin)) s"
for status in KILLED SURVIVED WAIVED EQUIVALENT NOBUILD TIMEOUT LINE_GONE ERROR; do
  [ -n "${count[$status]:-}" ] && echo "  $status ${count[$status]}"
done
# a row that does not build or whose line moved has not been run, so the table must be mended first
[ -n "${count[NOBUILD]:-}${count[LINE_GONE]:-}" ] && echo "rows that do not build or whose line is gone need review in mutants.tsv"
[ -z "${count[SURVIVED]:-}${count[TIMEOUT]:-}${count[ERROR]:-}${count[NOBUILD]:-}${count[LINE_GONE]:-}" ]
