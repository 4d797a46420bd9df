#!/bin/bash
# run one named step of make test and print one verdict line; a failing step listed in dv/known_issues.txt is KNOWN
name=$1
shift
cd "$(dirname "$0")/.." || exit 1
log=build/logs/${name//[^A-Za-z0-9_.-]/_}.log
mkdir -p build/logs
listed=0
grep -qx "$name" dv/known_issues.txt 2>/dev/null && listed=1
start=$SECONDS
if "$@" > "$log" 2>&1; then
  if [ $listed = 1 ]; then
    echo "FAIL $name passes but is listed in dv/known_issues.txt ($((SECONDS - start)) s)"
    exit 1
  fi
  echo "PASS $name ($((SECONDS - start)) s)"
elif [ $listed = 1 ]; then
  echo "KNOWN $name ($log, $((SECONDS - start)) s)"
else
  echo "FAIL $name ($log, $((SECONDS - start)) s)"
  exit 1
fi
