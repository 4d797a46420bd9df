#!/bin/bash
# build and run the data path unit test, every shipped build unless builds are given
cd "$(dirname "$0")/../../.." || exit 1
out=build/dp
mkdir -p $out
files="rtl/cht_pkg.sv rtl/cht_dp_pkg.sv rtl/cht_fifo.sv rtl/cht_ram_1rw.sv rtl/cht_ram_1rw_staged.sv rtl/cht_ram_1r1w.sv rtl/cht_hash.sv
  rtl/cht_dp_restore.sv rtl/cht_dp_rd.sv rtl/cht_dp_fill_buf.sv rtl/cht_dp_wb_buf.sv rtl/cht_dp_cmdq.sv
  rtl/cht_data_path.sv dv/unit/dp/tb_cht_data_path.sv"
# the last build runs the macro mapping of the RAM wrappers on the layout build's geometry
macros="+define+CHT_ASAP7_MACROS+CHT_CAPACITY_KIB=256"
builds=("" "+define+CHT_R=1" "+define+CHT_R=2" "+define+CHT_R=8" "+define+CHT_WAYS=8+CHT_MSHRS=16+CHT_DOMAINS=4" "$macros")
[ $# -gt 0 ] && builds=("$@")
status=0
for d in "${builds[@]}"; do
  tag=$(echo "default$d" | tr -c 'a-zA-Z0-9\n' '_')
  extra=""
  [ "$d" = "$macros" ] && extra="rtl/cht_ram_1rw_asap7.sv rtl/cht_ram_1rw_group_asap7.sv rtl/cht_ram_1rw_staged_asap7.sv
    rtl/cht_ram_1r1w_asap7.sv dv/unit/dp/macro_models.sv"
  if ! verilator --binary --timing --assert -j 4 -Wno-lint -Wno-style -Wno-fatal $d -Irtl $extra $files \
    --top-module tb_cht_data_path --Mdir $out/obj_$tag -o tb >$out/build_$tag.log 2>&1; then
    echo "FAIL build [$d] ($out/build_$tag.log)"
    status=1
    continue
  fi
  # registers start from random values, several seeds on the default build
  seeds=1
  [ -z "$d" ] && seeds="1 2 3"
  for seed in $seeds; do
    log=$out/run_${tag}_$seed.log
    if timeout 600 $out/obj_$tag/tb +verilator+rand+reset+2 +verilator+seed+$seed >$log 2>&1 && grep -q '^PASS' $log; then
      echo "PASS [$d] seed $seed $(grep -m1 '^responses' $log)"
    else
      echo "FAIL [$d] seed $seed ($log)"
      grep -m5 -E 'ERROR|Error' $log
      status=1
    fi
  done
done
exit $status
