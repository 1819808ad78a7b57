#!/usr/bin/env bash
# Structural check of one build in Yosys
set -euo pipefail
build=${1:?build name}
root=$(cd "$(dirname "$0")/.." && pwd)
export KRN_ROOT=$root
export TMPDIR=${TMPDIR:-/tmp}
out=$root/build/elab
mkdir -p "$out"
log=$out/$build.log

echo "elab: reading rtl/$build.f"
# read, convert processes, then fail on latches, loops, undriven or multiply driven nets
if ! yosys -q -l "$log" -p "
  read_slang -f $root/rtl/$build.f --top krn_tm -D SYNTHESIS
  hierarchy -top krn_tm
  proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  write_verilog -noattr $out/$build.v
" > /dev/null; then
  echo "elab: $build failed, see $log"
  grep -iE "error|warning" "$log" | head -40
  exit 1
fi
# an undriven net reads as a constant x after elaboration
undriven=$(grep -cE "assign .* = [0-9]+'[hb]x+;" "$out/$build.v" || true)
if [ "$undriven" -ne 0 ]; then
  echo "elab: $build has $undriven undriven nets:"
  grep -E "assign .* = [0-9]+'[hb]x+;" "$out/$build.v" | head -20
  exit 1
fi
rm -f "$out/$build.v"
echo "elab: $build clean"
