#!/bin/bash
# make coverage: merge the data of make test, report the RTL per unit and the cover points
set -u
cd "$(dirname "$0")/../.." || exit 1
data=build/coverage/data
out=build/coverage
exclusions=dv/coverage/exclusions.txt
configs="default r1 r2 r8 small"
target=90

fail() {
  echo "coverage: FAIL, $*" >&2
  exit 1
}

for tool in verilator_coverage genhtml; do
  command -v "$tool" >/dev/null || fail "missing tool $tool"
done
[ -f "$exclusions" ] || fail "missing $exclusions"
[ -f "$data/started" ] || fail "no coverage data in $data, run make test first"
stale=$(find rtl dv/coverage dv/tb.mk -newer "$data/started" -name '*.sv' -o -newer "$data/started" -name tb.mk)
[ -z "$stale" ] || fail "sources changed after make test: $stale"
for config in $configs; do
  [ -d "$data/$config" ] || fail "no coverage data of build $config in $data"
done
# every top-level test run leaves at least one file
for run in "$data"/*/*/; do
  ls "$run"*.dat >/dev/null 2>&1 || fail "no coverage data from ${run#"$data"/}, the run did not finish"
done

mapfile -t inputs < <(find "$data" -name '*.dat' | sort)
verilator_coverage --write "$out/merged.dat" "${inputs[@]}" > "$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge, see $out/merge.log"

# RTL points by unit, less the exclusions: an RTL file and line, or every line of the
# `ifndef SYNTHESIS blocks when the file lists that rule
rm -rf "$out/units" "$out/annotate"
mkdir -p "$out/units" "$out/annotate"
if grep -q '^`ifndef SYNTHESIS' "$exclusions"; then
  awk '
    FNR == 1 { depth = 0 }
    depth == 0 && /^[ \t]*`ifndef SYNTHESIS/ { depth = 1; print FILENAME, FNR; next }
    depth > 0 && /^[ \t]*`if/ { depth++ }
    depth > 0 && /^[ \t]*`endif/ { depth-- }
    depth > 0 { print FILENAME, FNR }' rtl/*.sv > "$out/checker_lines.txt"
else
  : > "$out/checker_lines.txt"
fi
tr '\001\002' '|=' < "$out/merged.dat" | awk -v list="$exclusions" -v checker="$out/checker_lines.txt" \
  -v dir="$out/units" '
  BEGIN {
    while ((getline row < list) > 0) {
      if (row ~ /^rtl\//) { split(row, field, /[ \t]+/); skip[field[1] ":" field[2]] = 1 }
    }
    while ((getline row < checker) > 0) { split(row, field, " "); skip[field[1] ":" field[2]] = 1 }
  }
  /^C / {
    match($0, /\|f=[^|]*/); file = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\|l=[^|]*/); line = substr($0, RSTART + 3, RLENGTH - 3)
    if (file !~ /^rtl\// || $0 ~ /\|t=user\|/ || (file ":" line) in skip) next
    name = file; sub(/^rtl\//, "", name)
    if (name ~ /^cht_up_/) unit = "upstream_port"
    else if (name ~ /^(cht_tag_|cht_dom_alloc|cht_hash)/) unit = "tag_pipeline"
    else if (name ~ /^(cht_mshr|cht_order_tickets)/) unit = "mshr"
    else if (name ~ /^(cht_data_path|cht_dp_)/) unit = "data_path"
    else if (name ~ /^cht_salt_/) unit = "salt_manager"
    else if (name ~ /^cht_apb_regs/) unit = "registers"
    else if (name ~ /^(cht_ram_|cht_fifo|cht_pkg)/) unit = "shared"
    else if (name == "cht_llc.sv") unit = "top_level"
    else { print "no unit for " file > "/dev/stderr"; failed = 1; next }
    gsub(/\|/, "\001"); gsub(/=/, "\002")
    print > (dir "/" unit ".dat"); print > (dir "/total.dat")
  }
  END { exit failed }' || fail "an RTL file belongs to no unit"

# figures of each unit, as verilator_coverage counts its line and branch points
units="upstream_port tag_pipeline mshr data_path salt_manager registers shared top_level total"
status=0
{
  echo "Line and branch coverage of rtl/*.sv over the runs of make test, target $target%"
  echo
  printf '%-14s %20s %20s  %s\n' unit lines branches verdict
} > "$out/report.txt"
for unit in $units; do
  # the top level holds instances only, and has points only if logic is added to it
  [ "$unit" = top_level ] && [ ! -f "$out/units/$unit.dat" ] && continue
  [ -f "$out/units/$unit.dat" ] || fail "no points of unit $unit"
  verilator_coverage --annotate "$out/annotate/$unit" "$out/units/$unit.dat" > "$out/units/$unit.log" 2>&1 ||
    fail "verilator_coverage could not annotate $unit, see $out/units/$unit.log"
  row=$(awk -v target="$target" -v name="${unit//_/ }" '
    / line +:/ { gsub(/[()\/]/, " "); lh = $4; lf = $5; seen++ }
    / branch +:/ { gsub(/[()\/]/, " "); bh = $4; bf = $5; seen++ }
    END {
      if (seen != 2 || lf == 0) exit 1
      verdict = (100 * lh >= target * lf && 100 * bh >= target * bf) ? "pass" : "FAIL"
      printf "%-14s %7d/%-5d %5.1f%% %7d/%-5d %5.1f%%  %s\n", name, lh, lf, 100 * lh / lf, bh, bf,
        bf ? 100 * bh / bf : 100, verdict
    }' "$out/units/$unit.log") || fail "no line or branch figures for $unit in $out/units/$unit.log"
  echo "$row" >> "$out/report.txt"
  [[ $row == *FAIL ]] && status=1
done

# cover points, every one hit at least once unless excluded
verilator_coverage --filter-type user --write "$out/points.dat" "$out/merged.dat" >> "$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not select the cover points"
declared=$(cat dv/coverage/*.sv | grep -c 'cover property')
{
  echo
  echo "Cover points, hits summed over every build"
  echo
  tr '\001\002' '|=' < "$out/points.dat" | awk -v list="$exclusions" -v declared="$declared" '
    BEGIN {
      while ((getline row < list) > 0) {
        if (row ~ /^c_/) { split(row, field, /[ \t]+/); excluded[field[1]] = 1 }
      }
    }
    /^C / {
      match($0, /\|o=[^|]*/); label = substr($0, RSTART + 3, RLENGTH - 3)
      count = $NF; points++
      verdict = count > 0 ? "" : (label in excluded ? "excluded" : "NEVER HIT")
      if (verdict == "NEVER HIT") missed++
      printf "%-36s %12d  %s\n", label, count, verdict
    }
    END {
      printf "\n%d points, %d declared, %d never hit\n", points, declared, missed
      if (points != declared || missed > 0) exit 1
    }' || echo "cover points FAIL"
} >> "$out/report.txt"
grep -q '^cover points FAIL' "$out/report.txt" && status=1

# points never reached, and pages for browsing
tr '\001\002' '|=' < "$out/units/total.dat" | awk '
  /^C / && $NF == 0 {
    match($0, /\|f=[^|]*/); file = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\|l=[^|]*/); line = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\|t=[^|]*/); type = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\|o=[^|]*/); what = substr($0, RSTART + 3, RLENGTH - 3)
    print file ":" line " " type " " what
  }' | sort -t: -k1,1 -k2,2n -u > "$out/missed.txt"
if ! verilator_coverage --write-info "$out/rtl.info" "$out/units/total.dat" >> "$out/merge.log" 2>&1 ||
  ! genhtml --quiet --branch-coverage --ignore-errors unused,empty -o "$out/html" "$out/rtl.info" \
    > "$out/genhtml.log" 2>&1; then
  echo "genhtml could not write $out/html, see $out/genhtml.log" >> "$out/report.txt"
  status=1
fi

cat "$out/report.txt"
echo
echo "${#inputs[@]} data files; points never reached in $out/missed.txt, annotated sources in $out/annotate"
if [ $status -eq 0 ]; then echo "coverage: pass"; else echo "coverage: FAIL"; fi
exit $status
