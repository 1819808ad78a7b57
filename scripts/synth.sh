#!/usr/bin/env bash
# Synthesis and static timing of each unit
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export KRN_ROOT=$root
export TMPDIR=/tmp
build_dir=$(realpath -m "${BUILD:-$root/build}")/synth
jobs=${JOBS:-2}
size=${KRN_BUILD:-large}
units=${UNITS:-"krn_csr krn_pfc_ctrl krn_cell_alloc krn_admission krn_mc_repl krn_sched krn_ingress krn_egress krn_read_engine krn_qm krn_cell_buffer"}
flow=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/Makefile

for tool in yosys sta python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done

mkdir -p "$build_dir"
failed=0

for unit in $units; do
  work=$build_dir/$unit
  if [ "${STA_ONLY:-0}" != 1 ]; then
    rm -rf "$work"
  fi
  rm -f "$work/row.tsv"
  mkdir -p "$work"
  flow_args=(-f "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$jobs"
    KRN_UNIT="$unit" KRN_BUILD="$size" KRN_RAM_BLACKBOX=1)
  results=$work/results/asap7/karnal_$unit/base
  reports=$work/reports/asap7/karnal_$unit/base
  start=$(date +%s)

  # Elaborate krn_tm and cut the unit out of it
  echo "synth: $unit ($size build), elaborating"
  if [ "${STA_ONLY:-0}" = 1 ]; then
    echo "synth: $unit, reusing the netlist of the last run"
  elif ! make "${flow_args[@]}" DESIGN_NAME=krn_tm do-yosys-canonicalize > "$work/canonicalize.log" 2>&1; then
    echo "synth: $unit failed in elaboration, see $work/canonicalize.log"
    tail -20 "$work/canonicalize.log"
    failed=1
    continue
  fi

  # Map to ASAP7 cells
  echo "synth: $unit, mapping"
  if [ "${STA_ONLY:-0}" = 1 ]; then
    :
  elif ! make "${flow_args[@]}" DESIGN_NAME="$unit" do-yosys > "$work/yosys.log" 2>&1; then
    echo "synth: $unit failed in synthesis, see $work/yosys.log"
    tail -20 "$work/yosys.log"
    failed=1
    continue
  fi

  # Write Liberty models of the black-box RAMs
  python3 "$root/syn/ram_macro_lib.py" "$reports/krn_ram_macros.txt" "$work/macros"

  # Time the netlist at the slow corner
  echo "synth: $unit, timing"
  lib_files=$(make "${flow_args[@]}" DESIGN_NAME="$unit" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if [ -z "$lib_files" ]; then
    echo "synth: $unit has no Liberty file list from the flow"
    failed=1
    continue
  fi
  if ! KRN_LIB_FILES="$lib_files $(ls "$work"/macros/*.lib 2> /dev/null | tr '\n' ' ')" \
    KRN_NETLIST="$results/1_2_yosys.v" KRN_TOP="$unit" KRN_SDC="$root/syn/constraint.sdc" \
    KRN_REPORT="$work/timing" sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
    echo "synth: $unit failed in timing, see $work/sta.log"
    tail -20 "$work/sta.log"
    failed=1
    continue
  fi
  minutes=$(awk -v s="$start" -v e="$(date +%s)" 'BEGIN { printf "%.1f", (e - s) / 60 }')

  # Collect the figures
  if ! row=$(python3 "$root/syn/summary.py" "$reports/synth_stat.txt" "$work/timing.rpt"); then
    echo "synth: $unit has no usable reports"
    failed=1
    continue
  fi
  printf "%s\t%s\t%s\t%s\n" "$unit" "$size" "$row" "$minutes" > "$work/row.tsv"
  echo "synth: $unit done in $minutes min: $(cut -f3-6 "$work/row.tsv")"
done

# Gather every unit timed so far
summary=$build_dir/summary.tsv
printf "unit\tbuild\tcells\tarea_um2\tworst_slack_ps\tlevels\tstart\tend\tminutes\n" > "$summary"
cat "$build_dir"/*/row.tsv >> "$summary" 2> /dev/null || true
column -t -s $'\t' "$summary"
exit $failed
