#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
jobs=${PNR_JOBS:-2}
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Usage: pnr.sh [gate] BLOCK... where the block gate is the whole reduced top, synthesized and
# simulated, and every other block is laid out alone.
if [ $# -eq 0 ]; then
  echo "pnr: no blocks given" >&2
  exit 1
fi
if [ ! -f "$root/rtl/hfh_top.f" ]; then
  echo "pnr: rtl/hfh_top.f does not exist, so there is no top to test" >&2
  exit 1
fi
mkdir -p "$work"

# Every block runs on its own copy of rtl/ and syn/, because a layout takes hours while the
# sources keep changing. The copy keeps file times, so that an unchanged source does not restart
# the flow.
block_flow() {
  local block=$1
  local dir=$work/$block
  mkdir -p "$dir"
  rm -rf "$dir/src"
  mkdir -p "$dir/src"
  cp -a "$root/rtl" "$root/syn" "$dir/src/"
  flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$dir/src/syn/config.mk"
    WORK_HOME="$dir" HFH_BUILD=reduced HFH_TOP="$block" NUM_CORES="${FLOW_CORES:-4}")
}

# GATE-LEVEL TEST
# The testbench starts the synthesized netlist of the reduced top from X in Icarus, initializes
# and configures it over AXI4-Lite and sends frames through to their records. It passes only on
# its own PASS line.
gate_test() {
  local dir=$work/hfh_top
  local netlist=$dir/results/asap7/hfh_top_reduced/base/1_2_yosys.v
  local start
  block_flow hfh_top
  rm -f "$dir/summary"
  if ! "${flow[@]}" synth > "$dir/synth.log" 2>&1; then
    echo "gate       not met (synthesis failed, see $dir/synth.log)" > "$dir/summary"
    return 1
  fi
  if ! iverilog -g2012 -D HFH_REDUCED -o "$dir/gate" -s gate_tb "$dir/src/syn/gate_tb.v" "$netlist" \
    "$cells"/*RVT*.v "$cells/empty.v" -f <(sed "s|^|$dir/src/|" "$dir/src/rtl/macros/sim/macros.f") \
    > "$dir/gate.build.log" 2>&1; then
    echo "gate       not met (Icarus build failed, see $dir/gate.build.log)" > "$dir/summary"
    return 1
  fi
  start=$SECONDS
  vvp -n "$dir/gate" > "$dir/gate.log" 2>&1 || true
  if ! grep -q '^PASS gate_tb' "$dir/gate.log" || grep -q '^FAIL' "$dir/gate.log"; then
    echo "gate       not met (test failed, see $dir/gate.log)" > "$dir/summary"
    return 1
  fi
  echo "gate       met (synthesized reduced top, $((SECONDS - start)) s in Icarus)" > "$dir/summary"
}

# LAYOUT
# A block that stops in a stage is reported with that stage. The report script writes no report
# when a section cannot be produced, so a missing report is a failure too.
layout() {
  local block=$1
  local dir=$work/$block
  local stage
  block_flow "$block"
  rm -f "$dir/summary" "$dir/report.txt"
  for stage in synth floorplan place cts route finish; do
    if ! "${flow[@]}" $stage > "$dir/$stage.log" 2>&1; then
      printf '%-15s not met (%s failed, see %s)\n' "$block" $stage "$dir/$stage.log" > "$dir/summary"
      return 1
    fi
  done
  HFH_REPORT="$dir/report.txt" "${flow[@]}" run RUN_SCRIPT="$dir/src/syn/pnr_report.tcl" \
    > "$dir/report.log" 2>&1 || true
  if [ ! -s "$dir/report.txt" ]; then
    printf '%-15s not met (report incomplete, see %s)\n' "$block" "$dir/report.log" > "$dir/summary"
    return 1
  fi
  printf '%-15s %s\n' "$block" "$(tail -1 "$dir/report.txt")" > "$dir/summary"
  grep -q '^Sign-off: met' "$dir/report.txt"
}

run_block() {
  if [ "$1" = gate ]; then
    gate_test
  else
    layout "$1"
  fi
}

# BLOCKS
# At most PNR_JOBS blocks run at once, in the order given.
status=0
running=0
for block in "$@"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  echo "pnr: $block"
  run_block "$block" &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done

# SUMMARY
for block in "$@"; do
  name=$([ "$block" = gate ] && echo hfh_top || echo "$block")
  if [ -f "$work/$name/report.txt" ]; then
    cat "$work/$name/report.txt"
    echo
  fi
done
for block in "$@"; do
  name=$([ "$block" = gate ] && echo hfh_top || echo "$block")
  cat "$work/$name/summary" 2> /dev/null || { echo "$block: no result"; status=1; }
done
exit $status
