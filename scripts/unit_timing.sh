#!/usr/bin/env bash
set -euo pipefail

unit=$1
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${2:-$root/build/syn/unit}")/$unit
list=$root/rtl/$unit/$unit.f
export TMPDIR=/tmp

if [ ! -f "$list" ]; then
  echo "$unit: no file list $list" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$out"

# LIBRARIES
# Slow corner, RVT only, like the ORFS default for ASAP7.
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
std_libs="$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macro_libs=$(ls "$libdir"/fake*.lib)
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
liberty_args=$(for lib in $std_libs; do printf -- '-liberty %s ' "$lib"; done)
files=$(sed "s|^|$root/|" "$root/rtl/hfh_lib.f" "$list" | tr '\n' ' ')
stale=$(find $files -newer "$out/netlist.v" 2> /dev/null || echo missing)
[ -f "$out/memories.json" ] || stale=missing

# SYNTHESIS
# Every macro is read as a blackbox, because slang rejects an unknown module even in an
# unused generate branch of the RAM wrapper.
cat > "$out/abc.constr" <<EOF
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
EOF

cat > "$out/synth.ys" <<EOF
read_liberty -overwrite -setattr liberty_cell -lib $(echo $std_libs $macro_libs)
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top $unit $files
hierarchy -check -top $unit
synth -top $unit -flatten -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v -run :fine
write_json $out/memories.json
synth -top $unit -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v -run fine:
chformal -remove
delete t:\$print
rename -wire -suffix _reg
opt -purge
dfflibmap $liberty_args $dont_use
opt
setundef -zero
abc -script $FLOW_HOME/scripts/abc_speed.script $liberty_args $dont_use -constr $out/abc.constr -D 1666
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/stat.txt stat $liberty_args $(for lib in $macro_libs; do printf -- '-liberty %s ' "$lib"; done)
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/netlist.v
EOF

# A netlist newer than every source is reused.
if [ -n "$stale" ] && ! yosys -q -l "$out/yosys.log" "$out/synth.ys" > /dev/null 2>&1; then
  rm -f "$out/netlist.v"
  echo "$unit: synthesis failed, see $out/yosys.log" >&2
  grep -m5 -i "error" "$out/yosys.log" >&2 || true
  exit 1
fi

# MEMORY LIMIT
# The flow refuses an inferred memory over 4,096 bits, even one that maps to flops.
memory_note=""
if ! python3 "$FLOW_HOME/scripts/mem_dump.py" --max-bits 4096 "$out/memories.json" \
  > "$out/memories.txt" 2>&1; then
  memory_note="  (memory over the flow's 4,096-bit limit, see $out/memories.txt)"
fi

# STATIC TIMING
lefdir=$FLOW_HOME/platforms/asap7/lef
cat > "$out/sta.tcl" <<EOF
source $FLOW_HOME/platforms/asap7/liberty_suppressions.tcl
source $root/syn/timing_report.tcl
foreach lef {$(echo $lefdir/asap7_tech_1x_201209.lef $lefdir/asap7sc7p5t_28_R_1x_220121a.lef $lefdir/fake*.lef)} {
  read_lef \$lef
}
foreach lib {$(echo $std_libs $macro_libs)} {
  read_liberty \$lib
}
read_verilog $out/netlist.v
link_design $unit

read_sdc $root/syn/unit.sdc

# The reset tree is not built before placement, so only data pins are timed. High-fanout nets
# are buffered as placement would buffer them, because unbuffered they hide the logic depth.
sta::set_recovery_removal_checks_enabled 0
source $FLOW_HOME/platforms/asap7/setRC.tcl
repair_design -pre_placement

set report [open $out/timing.txt w]
report_clock_slacks \$report
report_worst_paths \$report 10
close \$report
EOF

if ! openroad -no_init -no_splash -exit -threads 1 "$out/sta.tcl" > "$out/sta.log" 2>&1; then
  echo "$unit: static timing failed, see $out/sta.log" >&2
  exit 1
fi

# SUMMARY
cells=$(awk '/^ *[0-9]+ +[0-9.E+-]* *cells$/ {print $1; exit}' "$out/stat.txt")
macros=$(awk '$3 ~ /^fake/ {n += $1} END {print n + 0}' "$out/stat.txt")
worst=$(awk '/startpoint -> endpoint/ {getline; print; exit}' "$out/timing.txt")
printf '%-10s %7d %4d %s%s\n' "$unit" "$((cells - macros))" "$macros" "$worst" "$memory_note"
