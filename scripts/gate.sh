#!/usr/bin/env bash
# Gate-level runs of the reduced krn_tm netlist
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
build_dir=$(realpath -m "${BUILD:-$root/build}")/gate
synth_dir=$build_dir/synth
netlist=$synth_dir/results/asap7/karnal_gate/base/1_2_yosys.v
stat=$synth_dir/reports/asap7/karnal_gate/base/synth_stat.txt
macro_models=("$root"/dv/macros/*.sv)
cells=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7/verilog/stdcell
jobs=${JOBS:-2}
test_name=${GATE_TEST:-cases}
seed=${SEED:-1}
failed=0

for tool in verilator iverilog vvp python3; do
  command -v "$tool" > /dev/null || { echo "gate: $tool not found"; exit 1; }
done

seconds_since() {
  echo $(($(date +%s) - $1))
}

# Check the netlist
for file in "$netlist" "$stat" "$synth_dir/build.txt"; do
  [ -f "$file" ] || { echo "gate: $file is missing, run make gate-synth first"; exit 1; }
done
if [ "$(cat "$synth_dir/build.txt")" != reduced ]; then
  echo "gate: the netlist in $synth_dir is not of the reduced build"
  exit 1
fi
cell_count=$(awk '$3 == "cells" && NF == 3 { n = $1 } /Number of cells:/ { n = $NF } END { print n }' "$stat")
[ -n "$cell_count" ] || { echo "gate: no cell count in $stat"; exit 1; }
echo "gate: netlist of $cell_count cells"

mkdir -p "$build_dir/sim"

# Strip the UDP tables from the combinational cell files for Verilator
comb_files=()
for family in AO OA SIMPLE INVBUF; do
  source_file=$(ls "$cells"/asap7sc7p5t_"$family"_RVT_*.v)
  sed '/^primitive/,/^endprimitive/d' "$source_file" > "$build_dir/sim/$family.v"
  comb_files+=("$build_dir/sim/$family.v")
done

# Run the X check in Icarus
echo "gate: building the X check"
start=$(date +%s)
xcheck_result=FAIL
if iverilog -g2012 -o "$build_dir/sim/xcheck.vvp" "$root/dv/gate/tb_xcheck.v" "$netlist" \
  "${macro_models[@]}" "$cells"/*RVT*.v "$cells/empty.v" > "$build_dir/sim/xcheck_build.log" 2>&1; then
  vvp -n "$build_dir/sim/xcheck.vvp" 2>&1 | tee "$build_dir/sim/xcheck.log" || true
  if grep -q "^xcheck: PASS" "$build_dir/sim/xcheck.log" && ! grep -q "FAIL" "$build_dir/sim/xcheck.log"; then
    xcheck_result=PASS
  fi
else
  tail -30 "$build_dir/sim/xcheck_build.log"
  echo "gate: the X check did not build"
fi
[ "$xcheck_result" = PASS ] || failed=1
xcheck_seconds=$(seconds_since "$start")
echo "gate: X check $xcheck_result in $xcheck_seconds s"

# Spread each cell type over copies of its model, which keeps Verilator's inlining linear
python3 "$root/scripts/gate_cells.py" "${GATE_CELL_COPIES:-128}" "$netlist" "$build_dir/sim/netlist_cells.v" \
  "$build_dir/sim/cell_copies.v" "${comb_files[@]}" "$root/dv/gate/asap7_seq.v" || exit 1

# Build the traffic test on the netlist
echo "gate: building the Verilator testbench"
start=$(date +%s)
if ! verilator --binary -j "$jobs" --timing --x-initial unique --x-assign unique -Wno-fatal -Wno-lint \
  -Wno-style -Wno-SPECIFYIGN -Wno-WIDTH -Wno-CASEINCOMPLETE -O2 --output-split 20000 -MAKEFLAGS OPT_FAST=-O1 \
  +define+KRN_BUILD_REDUCED \
  +incdir+"$root/rtl/common" +incdir+"$root/rtl/ingress" +incdir+"$root/dv/tb" +incdir+"$root/dv/tlm" \
  "$root/rtl/common/krn_pkg.sv" "$root/dv/tb/krn_tb_if.sv" "$root/dv/tb/krn_tb_pkg.sv" \
  "$root/dv/gate/tb_gate.sv" "$build_dir/sim/netlist_cells.v" "${macro_models[@]}" "$build_dir/sim/cell_copies.v" \
  "$cells/empty.v" --top-module tb_gate -Mdir "$build_dir/sim/obj" -o Vtb_gate \
  > "$build_dir/sim/build.log" 2>&1; then
  tail -30 "$build_dir/sim/build.log"
  echo "gate: FAIL the Verilator testbench did not build"
  echo "gate: $cell_count cells, $test_name not built, X check $xcheck_result ($xcheck_seconds s)"
  exit 1
fi
build_seconds=$(seconds_since "$start")
echo "gate: built in $build_seconds s"

# Run the traffic test
run_dir=$build_dir/sim/$test_name
rm -rf "$run_dir"
mkdir -p "$run_dir"
echo "gate: running $test_name, seed $seed"
start=$(date +%s)
if "$build_dir/sim/obj/Vtb_gate" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$test_name" \
  +OUT="$run_dir" +CASES="$root/dv/tests/cases/frames.hex" 2>&1 | tee "$run_dir/run.log" &&
  grep -q "every check in simulation passed" "$run_dir/run.log" &&
  python3 "$root/scripts/check_pcap.py" "$run_dir" | tee -a "$run_dir/run.log"; then
  test_result=PASS
else
  test_result=FAIL
  failed=1
fi
run_seconds=$(seconds_since "$start")
echo "gate: $test_name on the netlist $test_result in $run_seconds s"

echo "gate: $cell_count cells, $test_name $test_result (build $build_seconds s, run $run_seconds s), X check $xcheck_result ($xcheck_seconds s)"
exit $failed
