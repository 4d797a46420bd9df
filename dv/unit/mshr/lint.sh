#!/bin/bash
# lint the MSHR file in every build and elaborate it with slang
set -u
cd "$(dirname "$0")/../../.."
files="rtl/cht_ram_1r1w.sv rtl/cht_mshr_pick.sv rtl/cht_order_tickets.sv rtl/cht_mshr_entry.sv rtl/cht_mshr_offer.sv rtl/cht_mshr_serve.sv rtl/cht_mshr.sv"
status=0
for defines in "" "+define+CHT_R=1" "+define+CHT_R=2" "+define+CHT_R=8" \
  "+define+CHT_WAYS=8+CHT_MSHRS=16+CHT_DOMAINS=4"; do
  log=$(verilator --lint-only -Wall -Irtl $defines rtl/cht_pkg.sv $files --top-module cht_mshr 2>&1)
  own=$(echo "$log" | grep -E '^%(Warning|Error)' | grep -v 'Exiting due to' | grep -v 'rtl/cht_pkg.sv')
  package=$(echo "$log" | grep -E '^%Warning' | grep -c 'rtl/cht_pkg.sv')
  if [ -n "$own" ]; then
    echo "lint ${defines:-default}: FAIL"
    echo "$own"
    status=1
  else
    echo "lint ${defines:-default}: clean (package warnings $package)"
  fi
done
if slang -Irtl rtl/cht_pkg.sv $files --top cht_mshr 2>&1 | grep -q '0 errors, 0 warnings'; then
  echo "slang: clean"
else
  echo "slang: FAIL"
  status=1
fi
exit $status
