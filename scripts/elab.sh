#!/usr/bin/env bash
# Elaborate one top with Yosys and read_slang, and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
top=$1
files=$2
out=$3/$top
mkdir -p "$out"

# Macros are checked as black boxes, as synthesis sees them
macros=$(sed -n 's|.*/\(fake[a-z0-9_]*\)\.sv$|--blackboxed-module \1|p' rtl/macros/sim/macros.f | tr '\n' ' ')
yosys -q -l "$out/yosys.log" -p "
  read_slang $files --top $top --ignore-assertions $macros;
  hierarchy -top $top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
  check -assert -nolatches;
" || { tail -30 "$out/yosys.log"; exit 1; }
grep -q "Found and reported 0 problems" "$out/yosys.log" || { grep -A5 -i "warning\|problem" "$out/yosys.log" | head -40; exit 1; }
