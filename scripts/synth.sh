#!/usr/bin/env bash
# Synthesis and static timing of krn_tm
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export KRN_ROOT=$root
export TMPDIR=/tmp
build_dir=$(realpath -m "${BUILD:-$root/build}")/synth
jobs=${JOBS:-2}
size=${KRN_BUILD:-large}
all_units="krn_csr krn_pfc_ctrl krn_pfc_watchdog krn_cell_alloc krn_admission krn_mc_repl krn_sched krn_ingress krn_egress krn_read_engine krn_qm krn_cell_buffer"
units=${UNITS:-$all_units}

# Parts of the units that are timed through their parts
declare -A unit_parts=(
  [krn_qm]="krn_qm_xblock krn_qm_pick krn_qm_pool krn_qm_rd_arb"
  [krn_read_engine]="krn_read_port krn_read_xbar"
  [krn_cell_buffer]="krn_rel_unit krn_rel_xbar"
  [krn_admission]="krn_adm_decide krn_adm_wred_draw krn_adm_group krn_adm_queue krn_adm_wred_curve krn_adm_pool"
)
if [ "$size" = large ]; then
  by_parts=${BY_PARTS-krn_qm krn_read_engine krn_cell_buffer krn_admission}
else
  by_parts=${BY_PARTS-}
fi
flow=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/Makefile
sta_only=${STA_ONLY:-0}
streams=${STREAMS:-1}
memory_gb=${SYNTH_MEMORY_GB:-}
case $streams in
  '' | *[!0-9]* | 0) echo "synth: STREAMS must be a positive number, not '$streams'"; exit 1 ;;
esac
case $memory_gb in
  *[!0-9.]* | .) echo "synth: SYNTH_MEMORY_GB must be a number of GB, not '$memory_gb'"; exit 1 ;;
esac

for tool in yosys sta python3 /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done

# The flow's settings know the defines of the large and small builds only
defines=()
if [ "$size" = reduced ]; then
  defines=(VERILOG_DEFINES="-DKRN_BUILD_REDUCED -DSYNTHESIS")
fi

flow_command=(make -f "$flow" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="$jobs" KRN_BUILD="$size")
run_flow() {
  "${flow_command[@]}" "${defines[@]}" "$@"
}

minutes_since() {
  awk -v s="$1" -v e="$(date +%s)" 'BEGIN { printf "%.1f", (e - s) / 60 }'
}

mkdir -p "$build_dir"
echo "$size" > "$build_dir/build.txt"
failed=0

elab=$build_dir/elab
lib_files=$(run_flow WORK_HOME="$elab" KRN_UNIT=krn_tm DESIGN_NAME=krn_tm print-LIB_FILES |
  sed -n 's/^LIB_FILES: //p')
if [ -z "$lib_files" ]; then
  echo "synth: the flow gives no Liberty file list"
  exit 1
fi

if [ -n "${TIME_BLOCKS:-}" ]; then
  # Time single blocks, each elaborated alone with its default or wrapper sizes
  printf "block\tcells\tarea_um2\tworst_ps\tlevels\tstart\tend\n" > "$build_dir/blocks.tsv"
  for block in $TIME_BLOCKS; do
    work=$build_dir/blocks/$block
    results=$work/results/asap7/karnal_$block/base
    rm -rf "$work"
    mkdir -p "$work"
    echo "synth: block $block, elaborating and mapping"
    flow_args=(WORK_HOME="$work" KRN_UNIT="$block" DESIGN_NAME="$block" KRN_RAM_BLACKBOX=1 KRN_BLOCKS=1)
    if ! run_flow "${flow_args[@]}" do-yosys-canonicalize > "$work/canonicalize.log" 2>&1 ||
      ! run_flow "${flow_args[@]}" do-yosys > "$work/yosys.log" 2>&1; then
      echo "synth: block $block failed, see $work"
      failed=1
      continue
    fi
    python3 "$root/syn/ram_macro_lib.py" "$work/reports/asap7/karnal_$block/base/krn_ram_macros.txt" "$work/macros"
    if ! KRN_LIB_FILES="$lib_files $(find "$work/macros" -name '*.lib' | tr '\n' ' ')" \
      KRN_NETLIST="$results/1_2_yosys.v" KRN_TOP="$block" KRN_SDC="$root/syn/constraint.sdc" \
      KRN_REPORT="$work/timing" KRN_MODEL= sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
      > "$work/sta.log" 2>&1; then
      echo "synth: block $block failed in timing, see $work/sta.log"
      failed=1
      continue
    fi
    if ! row=$(python3 "$root/syn/summary.py" --block "$work/reports/asap7/karnal_$block/base/synth_stat.txt" \
      "$work/timing.rpt" "$work/timing.unconstrained.rpt"); then
      failed=1
      continue
    fi
    printf "%s\t%s\n" "$block" "$row" >> "$build_dir/blocks.tsv"
  done
  column -t -s $'\t' "$build_dir/blocks.tsv"
  exit $failed
fi

# Elaborate krn_tm once, with every RAM over 4,096 bits as a black box
elab_rtlil=$elab/results/asap7/karnal_krn_tm/base/1_1_yosys_canonicalize.rtlil
macro_list=$elab/reports/asap7/karnal_krn_tm/base/krn_ram_macros.txt
if [ "$sta_only" != 1 ] && [ "${REUSE_ELAB:-0}" != 1 ]; then
  echo "synth: elaborating krn_tm ($size build)"
  start=$(date +%s)
  rm -rf "$elab"
  mkdir -p "$elab"
  if ! run_flow WORK_HOME="$elab" KRN_UNIT=krn_tm DESIGN_NAME=krn_tm KRN_RAM_BLACKBOX=1 \
    do-yosys-canonicalize > "$elab/canonicalize.log" 2>&1; then
    echo "synth: elaboration failed, see $elab/canonicalize.log"
    tail -20 "$elab/canonicalize.log"
    exit 1
  fi
  echo "synth: elaborated in $(minutes_since "$start") min"
fi
[ -f "$elab_rtlil" ] || { echo "synth: no elaborated krn_tm in $elab"; exit 1; }

# Write Liberty models of the black-box RAMs
python3 "$root/syn/ram_macro_lib.py" "$macro_list" "$elab/macros"
macro_libs=$(find "$elab/macros" -name '*.lib' | sort | tr '\n' ' ')

# Map one design to ASAP7 cells, with the named parts as black boxes
synth_one() {
  local unit=$1 design=$2 nick=$3 parts=${4:-}
  local work=$build_dir/$nick
  local results=$work/results/asap7/karnal_$nick/base
  local start
  start=$(date +%s)

  if [ "$sta_only" != 1 ]; then
    rm -rf "$work"
    mkdir -p "$results"

    # Cut the design out of the elaborated top
    echo "synth: $nick, cutting $design out of krn_tm"
    if [ "$nick" = whole ]; then
      cp "$elab_rtlil" "$results/1_1_yosys_canonicalize.rtlil"
    elif ! KRN_ELAB="$elab_rtlil" KRN_UNIT="$unit" KRN_UNITS="$all_units" KRN_PARTS="$parts" \
      KRN_MAP="$work/instances.txt" KRN_CUT="$results/1_1_yosys_canonicalize.rtlil" \
      yosys -q -c "$root/syn/cut.tcl" > "$work/cut.log" 2>&1; then
      echo "synth: $nick failed in the cut, see $work/cut.log"
      tail -20 "$work/cut.log"
      return 1
    fi

    # Map to ASAP7 cells and keep the peak memory
    echo "synth: $nick, mapping"
    if ! /usr/bin/time -v -o "$work/time.txt" "${flow_command[@]}" "${defines[@]}" WORK_HOME="$work" \
      KRN_UNIT="$nick" DESIGN_NAME="$design" do-yosys > "$work/yosys.log" 2>&1; then
      echo "synth: $nick failed in synthesis, see $work/yosys.log"
      tail -20 "$work/yosys.log"
      return 1
    fi
    minutes_since "$start" > "$work/minutes.txt"
    awk -F': ' '/Maximum resident set size/ { printf "%.2f\n", $2 / 1048576 }' "$work/time.txt" \
      > "$work/peak_gb.txt"
    echo "synth: $nick mapped in $(cat "$work/minutes.txt") min, peak $(cat "$work/peak_gb.txt") GB"
  fi
  [ -f "$results/1_2_yosys.v" ] || { echo "synth: $nick has no netlist"; return 1; }
}

# Fail on negative slack here too, because a run without the assembly has no summary
check_slack() {
  local name=$1 report=$2
  local wns
  wns=$(awk '$1 == "wns" && $2 == "max" { print $3 }' "$report")
  if [ -z "$wns" ]; then
    echo "synth: $name has no worst slack in $report"
    return 1
  elif awk -v wns="$wns" 'BEGIN { exit !(wns < 0) }'; then
    echo "synth: $name has negative slack ($wns ps)"
    return 1
  fi
}

# Time a unit or part at the slow corner and write its timing model
time_unit() {
  local unit=$1
  local work=$build_dir/$unit
  echo "synth: $unit, timing"
  rm -f "$work/model.lib" "$work/model.const"
  if ! KRN_LIB_FILES="$lib_files $macro_libs" \
    KRN_NETLIST="$work/results/asap7/karnal_$unit/base/1_2_yosys.v" KRN_TOP="$unit" \
    KRN_SDC="$root/syn/constraint.sdc" KRN_REPORT="$work/timing" KRN_MODEL="$work/model.lib" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1; then
    echo "synth: $unit failed in timing, see $work/sta.log"
    tail -20 "$work/sta.log"
    return 1
  fi
  echo "$(grep '^sta: ' "$work/sta.log" | tr '\n' ' ')"
  check_slack "$unit" "$work/timing.wns.rpt"
}

# Time a glue netlist with a copy of the model of its unit or part for each instance. A unit
# assembled from its parts gets a model of its own, which the assembled top then takes.
assemble() {
  local design=$1 nick=$2 budget=$3 model=$4
  local work=$build_dir/$nick
  local status=0 missing="" plain name source start
  echo "synth: assembling $design from the models of its instances"
  rm -rf "$work/models" "$work"/timing* "$work/model.lib" "$work/model.const"
  mkdir -p "$work/models"
  while read -r plain name _; do
    source=$build_dir/$name/model.lib
    if [ ! -f "$source" ]; then
      case " $missing " in *" $name "*) ;; *) missing="$missing $name" ;; esac
      continue
    fi
    sed -e "s/^library (${name}_model)/library (${plain}_model)/" -e "s/cell (\"$name\")/cell (\"$plain\")/" \
      "$source" > "$work/models/$plain.lib"
    if [ -f "${source%.lib}.const" ]; then
      cp "${source%.lib}.const" "$work/models/$plain.const"
    fi
  done < "$work/instances.txt"
  if [ -n "$missing" ]; then
    echo "synth: no timing model of$missing, so paths through these are not timed"
    [ -n "$model" ] && return 1
    status=1
  fi
  start=$(date +%s)
  if ! KRN_LIB_FILES="$lib_files $macro_libs $(find "$work/models" -name '*.lib' | sort | tr '\n' ' ')" \
    KRN_NETLIST="$work/results/asap7/karnal_$nick/base/1_2_yosys.v" KRN_TOP="$design" \
    KRN_SDC="$root/syn/constraint.sdc" KRN_PORT_BUDGET="$budget" KRN_REPORT="$work/timing" \
    KRN_MODEL_DIR="$work/models" KRN_MODEL="$model" /usr/bin/time -v -o "$work/sta_time.txt" \
    sta -no_init -no_splash -exit "$root/syn/sta_top.tcl" > "$work/sta.log" 2>&1; then
    echo "synth: the assembled $design failed in timing, see $work/sta.log"
    tail -20 "$work/sta.log"
    return 1
  fi
  echo "$(grep '^sta: ' "$work/sta.log" | tr '\n' ' ')"
  echo "synth: $design timed in $(minutes_since "$start") min, peak $(awk -F': ' \
    '/Maximum resident set size/ { printf "%.2f", $2 / 1048576 }' "$work/sta_time.txt") GB"
  check_slack "$design" "$work/timing.wns.rpt" || status=1
  return $status
}

if [ "${SYNTH_WHOLE:-0}" = 1 ]; then
  # Take krn_tm whole, without timing models
  if synth_one krn_tm krn_tm whole; then
    work=$build_dir/whole
    KRN_LIB_FILES="$lib_files $macro_libs" KRN_NETLIST="$work/results/asap7/karnal_whole/base/1_2_yosys.v" \
      KRN_TOP=krn_tm KRN_SDC="$root/syn/constraint.sdc" KRN_PORT_BUDGET=0.3 KRN_REPORT="$work/timing" \
      KRN_MODEL= sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1 ||
      failed=1
  else
    failed=1
  fi
  exit $failed
fi

# Map and time a unit whole, or its glue with the models of its parts
synth_unit() {
  local unit=$1 parts=$2
  if [ -z "$parts" ]; then
    synth_one "$unit" "$unit" "$unit" && time_unit "$unit"
  else
    synth_one "$unit" "$unit" "$unit" "$parts" && assemble "$unit" "$unit" 0.0 "$build_dir/$unit/model.lib"
  fi
}

# Expected minutes and peak GB of each job, from the last runs of make synth. The glue of a
# unit timed through its parts (+glue) includes its assembled timing. A job missing here
# takes 1 minute and 1 GB. krn_csr and krn_cell_alloc have no large peak of their own, and
# krn_csr no large run time on the current RTL (its mapping was stopped after 46 minutes).
expected_small="
krn_qm 23.2 0.82
krn_admission 13.0 0.74
krn_csr 11.1 0.73
krn_read_engine 9.0 0.52
krn_egress 2.5 0.24
krn_cell_buffer 1.9 0.30
krn_ingress 1.4 0.22
krn_sched 1.0 0.22
krn_cell_alloc 0.7 0.18
krn_pfc_watchdog 0.3 0.17
krn_pfc_ctrl 0.2 0.17
krn_mc_repl 0.2 0.17
"
expected_large="
krn_admission+glue 98.2 1.01
krn_cell_buffer+glue 46.0 1.46
krn_csr 60.0 3.00
krn_read_xbar 49.0 2.92
krn_rel_xbar 47.0 1.06
krn_qm+glue 19.7 2.59
krn_read_engine+glue 19.1 5.47
krn_cell_alloc 16.4 3.00
krn_cell_buffer 106.7 2.56
krn_adm_queue 4.5 0.31
krn_adm_decide 3.7 0.22
krn_ingress 2.9 1.00
krn_read_port 2.5 0.19
krn_adm_wred_draw 1.8 0.17
krn_adm_group 1.7 0.19
krn_sched 1.4 1.00
krn_egress 1.3 1.00
krn_adm_wred_curve 0.8 0.17
krn_adm_pool 0.7 0.17
krn_pfc_watchdog 0.6 1.00
krn_pfc_ctrl 0.5 1.00
krn_mc_repl 0.5 1.00
krn_qm_xblock 0.5 0.17
krn_rel_unit 0.5 0.17
krn_qm_pick 0.3 0.17
krn_qm_pool 0.2 0.17
krn_qm_rd_arb 0.2 0.17
"
declare -A expected_minutes=() expected_peak=()
while read -r name minutes peak; do
  [ -n "$name" ] || continue
  expected_minutes[$name]=$minutes
  expected_peak[$name]=$peak
done <<< "$(if [ "$size" = large ]; then echo "$expected_large"; else echo "$expected_small"; fi)"

# A stream waits with a new job while MemAvailable is below the job's peak plus this reserve,
# because the kernel killed mappings when the machine was down to about 1 GB.
memory_reserve_gb=4

# Map and time one unit, one part, or the glue of a unit after its parts
run_job() {
  local kind=$1 name=$2 part
  case $kind in
    part)
      if synth_one "$name" "$name" "$name" && time_unit "$name"; then
        echo "synth: part $name done"
      else
        return 1
      fi
      ;;
    glue)
      if [ "${REUSE_PARTS:-0}" != 1 ]; then
        for part in ${unit_parts[$name]}; do
          if [ "$(cat "$queue/done/$part")" != 0 ]; then
            echo "synth: $name is not assembled, because its part $part failed"
            return 1
          fi
        done
      fi
      synth_unit "$name" "${unit_parts[$name]}" && echo "synth: $name done"
      ;;
    *)
      synth_unit "$name" "" && echo "synth: $name done"
      ;;
  esac
}

# Check the memory guard for a job of the given peak, with the queue locked
memory_allows() {
  local peak=$1 running available
  [ -n "$memory_gb" ] || return 0
  running=$(cat "$queue"/running.* 2> /dev/null | awk '{ sum += $1 } END { print sum + 0 }')
  available=$(awk '$1 == "MemAvailable:" { printf "%.2f", $2 / 1048576 }' /proc/meminfo)
  awk -v running="$running" -v peak="$peak" -v budget="$memory_gb" -v available="$available" \
    -v reserve="$memory_reserve_gb" \
    'BEGIN { exit !((running == 0 || running + peak <= budget) && available >= peak + reserve) }'
}

# Take the first job whose parts are done and that the memory guard allows. Sets job to its
# line, to "wait" while jobs are left, or to "none".
take_job() {
  local line kind name part ready taken=""
  flock "$lock_fd"
  while read -r line; do
    read -r _ kind name _ <<< "$line"
    ready=1
    if [ "$kind" = glue ] && [ "${REUSE_PARTS:-0}" != 1 ]; then
      for part in ${unit_parts[$name]}; do
        [ -f "$queue/done/$part" ] || ready=0
      done
    fi
    if [ -z "$taken" ] && [ "$ready" = 1 ] && memory_allows "$(job_peak "$kind" "$name")"; then
      taken=$line
      job_peak "$kind" "$name" > "$queue/running.$stream"
    else
      echo "$line"
    fi
  done < "$queue/jobs" > "$queue/jobs.new"
  mv "$queue/jobs.new" "$queue/jobs"
  flock -u "$lock_fd"
  if [ -n "$taken" ]; then
    job=$taken
  elif [ -s "$queue/jobs" ]; then
    job=wait
  else
    job=none
  fi
}

job_key() {
  if [ "$1" = glue ]; then echo "$2+glue"; else echo "$2"; fi
}

job_peak() {
  local key
  key=$(job_key "$1" "$2")
  echo "${expected_peak[$key]:-1.0}"
}

job_minutes() {
  local key
  key=$(job_key "$1" "$2")
  echo "${expected_minutes[$key]:-1.0}"
}

# Run jobs from the queue until it is empty
run_stream() {
  local stream=$1 status=0 lock_fd kind name waited=0 job
  exec {lock_fd}> "$queue/lock"
  trap '[ -z "${current:-}" ] || echo 1 > "$queue/done/$current"' EXIT
  while :; do
    take_job
    if [ "$job" = none ]; then
      break
    elif [ "$job" = wait ]; then
      if [ $((waited % 20)) = 1 ]; then
        echo "synth: stream $stream waits for parts or memory" \
          "($(awk '$1 == "MemAvailable:" { printf "%.1f", $2 / 1048576 }' /proc/meminfo) GB available)"
      fi
      waited=$((waited + 1))
      sleep 15
      continue
    fi
    waited=0
    read -r _ kind name _ <<< "$job"
    current=$name
    [ "$kind" = glue ] && current=$name+glue
    echo "synth: stream $stream takes $name"
    if run_job "$kind" "$name"; then
      echo 0 > "$queue/done/$current"
    else
      echo 1 > "$queue/done/$current"
      status=1
    fi
    current=""
    rm -f "$queue/running.$stream"
  done
  trap - EXIT
  return $status
}

if [ "$streams" = 1 ]; then
  # Synthesize and time each unit, or its parts one after another and then its glue
  for unit in $units; do
    parts=""
    case " $by_parts " in *" $unit "*) parts=${unit_parts[$unit]:?synth: $unit has no parts} ;; esac
    if [ -n "$parts" ] && [ "${REUSE_PARTS:-0}" != 1 ]; then
      for part in $parts; do
        if synth_one "$part" "$part" "$part" && time_unit "$part"; then
          echo "synth: part $part done"
        else
          failed=1
        fi
      done
    fi
    if synth_unit "$unit" "$parts"; then
      echo "synth: $unit done"
    else
      failed=1
    fi
  done
else
  # List the jobs by the expected minutes from their start to the end of their unit, so a part
  # ranks with the glue that waits for it
  queue=$build_dir/streams
  rm -rf "$queue"
  mkdir -p "$queue/done"
  for unit in $units; do
    parts=""
    case " $by_parts " in *" $unit "*) parts=${unit_parts[$unit]:?synth: $unit has no parts} ;; esac
    if [ -z "$parts" ]; then
      echo "$(job_minutes unit "$unit") unit $unit"
      continue
    fi
    glue=$(job_minutes glue "$unit")
    echo "$glue glue $unit"
    if [ "${REUSE_PARTS:-0}" != 1 ]; then
      for part in $parts; do
        awk -v part="$(job_minutes part "$part")" -v glue="$glue" 'BEGIN { printf "%.1f", part + glue }'
        echo " part $part $unit"
      done
    fi
  done | sort -k1,1gr -k3,3 > "$queue/jobs"
  jobs_listed=$(wc -l < "$queue/jobs")

  # Map in background streams and wait for every one
  echo "synth: mapping $jobs_listed jobs in $streams streams${memory_gb:+, within $memory_gb GB}"
  start=$(date +%s)
  pids=()
  for ((stream = 1; stream <= streams; stream++)); do
    run_stream "$stream" &
    pids+=($!)
  done
  for pid in "${pids[@]}"; do
    wait "$pid" || failed=1
  done
  jobs_done=$(find "$queue/done" -type f | wc -l)
  if [ "$jobs_done" != "$jobs_listed" ]; then
    echo "synth: only $jobs_done of $jobs_listed jobs finished"
    failed=1
  fi
  echo "synth: streams done in $(minutes_since "$start") min"
fi

# Assemble krn_tm from the glue netlist and the unit models
if [ "${ASSEMBLE:-1}" != 1 ]; then
  echo "synth: the assembled top is not timed in this run"
  python3 "$root/syn/summary.py" --without-top "$build_dir" $units || failed=1
  exit $failed
fi
if [ "$sta_only" = 1 ] || synth_one krn_tm krn_tm assembly; then
  assemble krn_tm assembly 0.3 "" || failed=1
else
  failed=1
fi

# Gather the figures of every unit
if ! python3 "$root/syn/summary.py" "$build_dir" $all_units; then
  failed=1
fi
exit $failed
