#!/bin/bash
# usage: dv/slot.sh [--make] command...
# runs the command in one slot of the pool that CHT_SLOTS names, or at once when there is no pool;
# with --make the command is a make that takes its further jobs from the same pool
make_pool=0
if [ "${1:-}" = --make ]; then
  make_pool=1
  shift
fi
if [ -z "${CHT_SLOTS:-}" ]; then
  [ $make_pool = 1 ] && exec "$@" -j "${JOBS:-$(nproc)}"
  exec "$@"
fi

exec 9<>"$CHT_SLOTS" || exit 1
read -r -N 1 -u 9 token || exit 1

# the slot goes back even when the command is stopped, so the pool keeps its size
trap 'printf %s "$token" >&9; exit 143' TERM INT
if [ $make_pool = 1 ]; then
  MAKEFLAGS="-j --jobserver-auth=9,9" "$@"
else
  "$@" 9>&-
fi
status=$?
printf %s "$token" >&9
exit $status
