#!/usr/bin/env bash
# Elaborates one build in Yosys and fails on latches, loops, undriven or multiply driven nets.
set -euo pipefail
filelist=$1
top=$2
out=$3
mkdir -p "$out"
yosys -q -l "$out/yosys.log" -p "
  read_slang -f $filelist --top $top
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
  tee -o $out/stat.txt stat
" || { tail -30 "$out/yosys.log"; echo "FAIL elab $top"; exit 1; }
echo "PASS elab $top"
