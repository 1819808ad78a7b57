#!/usr/bin/env bash
# Model-check every Murphi model with rumur
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
mkdir -p "$out"
command -v rumur > /dev/null || { echo "model: rumur not found"; exit 1; }

status=0
for model in "$root"/model/*.m; do
  name=$(basename "$model" .m)
  # per-model options from a line "-- rumur options: ..." in the model
  options=$(sed -n 's/^-- rumur options: //p' "$model" | head -1)
  echo "model: $name compiling ${options}"
  if ! rumur $options "$model" --output "$out/$name.c" > "$out/$name.rumur.log" 2>&1 \
     || ! cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model: $name does not build"
    status=1
    continue
  fi
  echo "model: $name checking (limit 300 s)"
  start=$(date +%s)
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(grep -oE '[0-9]+ states' "$out/$name.log" | tail -1)
  if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "model: $name passed, $states, ${elapsed} s"
  elif [ $rc -eq 124 ]; then
    echo "model: $name timed out after 300 s"
    status=1
  else
    echo "model: $name FAILED, $states, ${elapsed} s"
    grep -iE "error|violated|deadlock" "$out/$name.log" | head -5
    status=1
  fi
done
exit $status
