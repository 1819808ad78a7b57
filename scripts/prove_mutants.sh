#!/usr/bin/env bash
# Equivalence proofs of surviving mutants
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=/tmp
out=build/eqy
mkdir -p "$out"
for tool in eqy sby yosys; do
  command -v "$tool" > /dev/null || { echo "prove_mutants: $tool not found"; exit 1; }
done

# Each proof also runs once on a non-equivalent edit of the same line, which must fail,
# so that a proof that cannot fail is caught.
declare -A control=(
  [7]="(ThreshBits + 1)'(inc_total);"
  [13]="assign charge_index = (charge_group >= 3'(LossyGroup - 1)) ? 3'(LossyGroup) : charge_group;"
  [23]="if (rx_tvalid && !in_ready) begin"
  [28]="if (group >= 3'(LossyGroup - 1)) begin"
  [33]="refresh_interval <= refresh_floor;"
)
declare -A method=(
  [7]="sat, depth 5"
  [13]="sat, depth 5"
  [23]="sat, depth 5"
  [28]="sat, depth 5"
  [33]="sat, depth 5"
)
limit=${PROVE_TIMEOUT:-900}

# Run eqy on one gate copy and print its DONE status
run_eqy() {
  local row=$1 work=$2
  timeout "$limit" eqy -f -j 2 -d "$work" "formal/eqy/mutant$row.eqy" > "$work.log" 2>&1
  local done_line
  done_line=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)' "$work.log" | tail -1)
  echo "${done_line#DONE (}"
}

status=0
for row in ${PROVE_ROWS:-7 13 23 28 33}; do
  gate=$out/mutant$row
  echo "mutant $row: control edit running"
  if ! python3 scripts/apply_mutant.py "$row" "$gate" "${control[$row]}"; then
    echo "mutant $row: NOT proved (the control edit does not apply)"
    status=1
    continue
  fi
  result=$(run_eqy "$row" "$gate.control")
  if [ "$result" != "FAIL" ]; then
    echo "mutant $row: NOT proved (the control edit gave '${result:-no result}' instead of FAIL)"
    status=1
    continue
  fi

  echo "mutant $row: proof running"
  if ! python3 scripts/apply_mutant.py "$row" "$gate"; then
    echo "mutant $row: NOT proved (the row does not apply)"
    status=1
    continue
  fi
  start=$SECONDS
  result=$(run_eqy "$row" "$gate.proof")
  seconds=$((SECONDS - start))
  if [ "$result" = "PASS" ]; then
    echo "mutant $row: equivalent (${method[$row]}, ${seconds} s)"
  else
    echo "mutant $row: NOT proved (eqy gave '${result:-no result}' after ${seconds} s, see $gate.proof.log)"
    status=1
  fi
done
exit $status
