#!/bin/bash
# tests of one build: every registered test, with prprime and the isolation figures at the default build only
config=$1
binary=build/tb_$config/Vtb
"$binary" --list | tr -s ' \n' '\n' | sed '/^$/d' | while read -r name; do
  case $name in
    prprime_* | perf_isolation*) [ "$config" = default ] && echo "$name" ;;
    *) echo "$name" ;;
  esac
done
