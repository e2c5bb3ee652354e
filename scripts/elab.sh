#!/usr/bin/env bash
# Elaborate one top with Yosys and read_slang, and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
top=$1
files=$2
out=$3/$top
mkdir -p "$out"
yosys -q -l "$out/yosys.log" -p "
  read_slang $files --top $top --ignore-assertions;
  hierarchy -top $top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
  check -assert -nolatches;
" || { tail -30 "$out/yosys.log"; exit 1; }
grep -q "Found and reported 0 problems" "$out/yosys.log" || { grep -A5 -i "warning\|problem" "$out/yosys.log" | head -40; exit 1; }
