#!/bin/bash
# usage: formal/run.sh [name...], every proof and the M20 check when none is named, longest first
# a name is an sby file in formal/, or file.task for one task of it
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/formal
jobs=${JOBS:-$(nproc)}
names=${*:-cht_mshr.targets cht_mshr.hazards m20 cht_up_order.checks cht_mshr.covers cht_mshr.wide_targets cht_dp_wb_buf cht_mshr.wide_covers cht_mshr.wide_hazards cht_mshr.lines cht_mshr.wide_lines cht_up_admit cht_mshr_pick cht_up_order.covers cht_tag_arb.prove cht_tag_arb.covers}
export TMPDIR=/tmp

# gold and gate copies of the file that M20 changes, the gate with the row's new text
equivalence() {
  local dir=$out/m20 file line old new
  IFS=$'\t' read -r _ _ _ file line old new _ < <(grep '^M20	' "$root/dv/mutants/mutants.tsv")
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp "$root/rtl/cht_pkg.sv" "$root/rtl/cht_dp_pkg.sv" "$root/formal/m20.eqy" "$dir"
  cp "$root/$file" "$dir/gold"
  python3 - "$root/$file" "$dir/gate/$(basename "$file")" "$line" "$old" "$new" <<'PY' || return 1
import sys
source, target, number, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
if lines[number - 1].strip() != old.strip():
    sys.exit("line %d no longer reads: %s" % (number, old))
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new.strip()
open(target, "w").write("\n".join(lines))
PY
  (cd "$dir" && eqy -f -j 1 m20.eqy)
}

check() {
  local name=$1 start=$SECONDS result=FAIL task=
  [ "$name" != "${name%%.*}" ] && task=${name#*.}
  if [ "$name" = m20 ]; then
    equivalence >"$out/m20.log" 2>&1 && result=PASS
  else
    (cd "$root/formal" && sby -f -d "$out/$name" "${name%%.*}.sby" $task) >"$out/$name.log" 2>&1 &&
      result=PASS
  fi
  printf '%-18s %s %4ds\n' "$name" "$result" $((SECONDS - start)) >"$out/$name.result"
}

# one proof, in its own slot of the job pool
if [ "${1:-}" = --check ]; then
  check "$2"
  exit 0
fi

mkdir -p "$out"
rm -f "$out"/*.result
for name in $names; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  "$root/dv/slot.sh" bash "$root/formal/run.sh" --check "$name" &
done
wait

status=0
for name in $names; do
  if [ -f "$out/$name.result" ]; then
    cat "$out/$name.result"
  else
    echo "$name FAIL, no result"
  fi
  grep -q ' PASS ' "$out/$name.result" 2>/dev/null || status=1
done
exit $status
