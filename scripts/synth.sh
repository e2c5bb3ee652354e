#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${HFH_TOP:-hfh_top}
work=$root/build/syn
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

if [ "$top" = hfh_top ] && [ ! -f "$root/rtl/hfh_top.f" ]; then
  echo "synth: rtl/hfh_top.f does not exist, so there is no top to synthesize" >&2
  exit 1
fi
mkdir -p "$work"

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" HFH_BUILD=full HFH_TOP="$top" NUM_CORES="${FLOW_CORES:-4}")

# SYNTHESIS
if ! "${flow[@]}" synth > "$work/flow.log" 2>&1; then
  tail -30 "$work/flow.log" >&2
  echo "synth: synthesis failed, see $work/flow.log" >&2
  exit 1
fi

# REPORT
# Every venue bank of the full build holds 8,192 instruments for each of 8 venues. A missed
# target fails the run after the report is shown.
rm -f "$work/report.txt"
if HFH_REPORT="$work/report.txt" HFH_VENUE_ENTRIES=$((8192 * 8)) \
  "${flow[@]}" run RUN_SCRIPT="$root/syn/synth_report.tcl" > "$work/report.log" 2>&1; then
  cat "$work/report.txt"
elif grep -q "targets missed" "$work/report.log" && [ -s "$work/report.txt" ]; then
  cat "$work/report.txt"
  echo "synth: $(grep -m1 'targets missed' "$work/report.log")" >&2
  exit 1
else
  tail -30 "$work/report.log" >&2
  echo "synth: report incomplete, see $work/report.log" >&2
  exit 1
fi
