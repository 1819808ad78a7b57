#!/usr/bin/env bash
# Run every SymbiYosys proof
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export KRN_ROOT=$root
export TMPDIR=/tmp
out=$root/build/formal
mkdir -p "$out"
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }

status=0
count=0
for proof in "$root"/formal/*/*.sby; do
  [ -e "$proof" ] || continue
  count=$((count + 1))
  name=$(basename "$proof" .sby)
  echo "formal: $name running"
  if sby -f -d "$out/$name" "$proof" > "$out/$name.log" 2>&1 && grep -q "DONE (PASS" "$out/$name.log"; then
    echo "formal: $name passed ($(grep -oE 'DONE \(PASS.*' "$out/$name.log" | head -1))"
  else
    echo "formal: $name FAILED"
    tail -5 "$out/$name.log"
    status=1
  fi
done
[ $count -gt 0 ] || { echo "formal: no proof found"; exit 1; }
exit $status
