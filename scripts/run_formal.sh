#!/usr/bin/env bash
# Run every SymbiYosys proof and the simulations of the proof harnesses
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export KRN_ROOT=$root
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
build=${1:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
out=$build/formal
proof_limit=${FORMAL_PROOF_SECONDS:-900}
sim_limit=${FORMAL_SIM_SECONDS:-600}
mkdir -p "$out"

for tool in sby yosys-smtbmc yices-smt2 verilator timeout; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

status=0
count=0
start=$SECONDS

# Run each proof and accept only a pass of the kind its file states
for proof in "$root"/formal/*/*.sby; do
  [ -e "$proof" ] || continue
  count=$((count + 1))
  name=$(basename "$proof" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$proof")
  depth=$(awk '$1 == "depth" { print $2 }' "$proof")
  case $mode in
    prove) kind="k-induction at depth ${depth:-?}" ;;
    bmc) kind="BMC depth ${depth:-?}" ;;
    *) kind="mode ${mode:-missing}" ;;
  esac
  echo "formal: $name running ($kind)"
  began=$SECONDS
  (cd "$root" && timeout "$proof_limit" sby -f -d "$out/$name" "$proof") > "$out/$name.log" 2>&1
  rc=$?
  took=$((SECONDS - began))
  result=failed
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$out/$name.log"; then
    case $mode in
      prove) grep -q "successful proof by k-induction" "$out/$name.log" && result=passed ;;
      bmc) [ -n "$depth" ] && result=passed ;;
    esac
  elif [ $rc -eq 124 ]; then
    result="timed out after ${proof_limit} s"
  fi
  if [ "$result" = passed ]; then
    echo "formal: $name passed, $kind, ${took} s"
  else
    echo "formal: $name FAILED ($result, rc $rc), $kind, ${took} s"
    grep -E "failed assertion|DONE|ERROR" "$out/$name.log" | tail -5
    status=1
  fi
done
[ $count -gt 0 ] || { echo "formal: no proof found"; exit 1; }

# Run each harness under Verilator with random stimulus
sims=0
for list in "$root"/formal/*/tb_*.f; do
  [ -e "$list" ] || continue
  sims=$((sims + 1))
  name=$(basename "$list" .f)
  dir=$out/sim/$name
  mkdir -p "$dir"
  echo "formal: $name building"
  began=$SECONDS
  mapfile -t sources < <(sed -e '/^[[:space:]]*$/d' -e "s#^#$root/#" "$list")
  if ! timeout "$sim_limit" verilator --binary -j 2 --assert --timing -Wno-fatal -Wno-lint -Wno-style \
      -CFLAGS -O0 -I"$root/rtl/common" "${sources[@]}" --top-module "$name" \
      -Mdir "$dir" -o Vtb > "$dir/build.log" 2>&1; then
    echo "formal: $name FAILED to build"
    tail -20 "$dir/build.log"
    status=1
    continue
  fi
  echo "formal: $name running"
  (cd "$dir" && timeout "$sim_limit" ./Vtb +verilator+rand+reset+2 +verilator+seed+1) > "$dir/run.log" 2>&1
  rc=$?
  sed -e "s/^/  /" "$dir/run.log" | grep -E "$name:" || true
  if [ $rc -eq 0 ] && grep -q "$name: PASS" "$dir/run.log"; then
    echo "formal: $name passed, $((SECONDS - began)) s"
  else
    echo "formal: $name FAILED (rc $rc)"
    tail -10 "$dir/run.log"
    status=1
  fi
done
[ $sims -gt 0 ] || { echo "formal: no harness simulation found"; exit 1; }

echo "formal: $count proofs and $sims simulations in $((SECONDS - start)) s"
exit $status
