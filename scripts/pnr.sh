#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${HFH_TOP:-hfh_top}
mode=${1:-all}
work=$root/build/pnr
results=$work/results/asap7/${top}_reduced/base
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

if [ "$top" = hfh_top ] && [ ! -f "$root/rtl/hfh_top.f" ]; then
  echo "pnr: rtl/hfh_top.f does not exist, so there is no top to lay out" >&2
  exit 1
fi
mkdir -p "$work"

# The layout takes hours while the sources keep changing, so it runs on a copy of rtl/ and syn/.
# The copy keeps file times, so that an unchanged source does not restart the flow.
src=$work/src
rm -rf "$src"
mkdir -p "$src"
cp -a "$root/rtl" "$root/syn" "$src/"

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/config.mk"
  WORK_HOME="$work" HFH_BUILD=reduced HFH_TOP="$top" NUM_CORES="${FLOW_CORES:-4}")

run_flow() {
  local target=$1
  echo "pnr: $target"
  if ! "${flow[@]}" "$target" > "$work/$target.log" 2>&1; then
    tail -30 "$work/$target.log" >&2
    echo "pnr: $target failed, see $work/$target.log" >&2
    exit 1
  fi
}

# The gate-level test starts the netlist from X in Icarus, initializes and configures it over
# AXI4-Lite and sends one frame through to its record. It passes only on its own PASS line.
gate_check() {
  local netlist=$1
  local name=$2
  local sim=$work/gate/$name
  local start
  mkdir -p "$work/gate"
  if [ "$top" != hfh_top ]; then
    echo "pnr: gate test of $name skipped, because the testbench drives hfh_top only"
    return 0
  fi
  iverilog -g2012 -D HFH_REDUCED -o "$sim" -s gate_tb "$src/syn/gate_tb.v" "$netlist" \
    "$cells"/*RVT*.v "$cells/empty.v" -f <(sed "s|^|$src/|" "$src/rtl/macros/sim/macros.f") \
    > "$sim.build.log" 2>&1 || { tail -20 "$sim.build.log" >&2; return 1; }
  start=$SECONDS
  vvp -n "$sim" > "$sim.log" 2>&1 || true
  if ! grep -q '^PASS gate_tb' "$sim.log" || grep -q '^FAIL' "$sim.log"; then
    tail -20 "$sim.log" >&2
    echo "pnr: gate test of $name failed, see $sim.log" >&2
    return 1
  fi
  echo "pnr: gate test of $name passed in $((SECONDS - start)) s"
}

status=0
gate_failures=""

# SYNTHESIS
run_flow synth
gate_check "$results/1_2_yosys.v" synthesized || { status=1; gate_failures+=" synthesized"; }
if [ "$mode" = gate ]; then
  exit $status
fi

# LAYOUT
for stage in floorplan place cts route finish; do
  run_flow $stage
done
gate_check "$results/6_final.v" routed || { status=1; gate_failures+=" routed"; }

# REPORT
# The report script writes no report when a section cannot be produced.
rm -f "$work/report.txt"
HFH_REPORT="$work/report.txt" "${flow[@]}" run RUN_SCRIPT="$src/syn/pnr_report.tcl" \
  > "$work/report.log" 2>&1 || true
if [ ! -s "$work/report.txt" ]; then
  tail -30 "$work/report.log" >&2
  echo "pnr: report incomplete, see $work/report.log" >&2
  exit 1
fi
# The report script times the layout only, so a failed gate test is added to its verdict here
if [ -n "$gate_failures" ]; then
  why="gate test failed on${gate_failures}"
  sed -i -e "s/^Sign-off: not met (\(.*\))$/Sign-off: not met (\1, $why)/" \
    -e "s/^Sign-off: met$/Sign-off: not met ($why)/" "$work/report.txt"
fi
cat "$work/report.txt"
grep -q '^Sign-off: met' "$work/report.txt" || status=1
exit $status
