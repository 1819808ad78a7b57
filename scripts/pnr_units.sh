#!/usr/bin/env bash
# Layouts of several units, one after another
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${BUILD:-$root/build}")
units=${UNITS:?give UNITS, smallest first}
summary=$build/pnr/summary.tsv
mkdir -p "$build/pnr"
failed=0

# lay out each unit and keep its row
for unit in $units; do
  echo "pnr_units: $(date -u +%H:%M) starting $unit"
  if make -C "$root" pnr UNIT="$unit" BUILD="$build" > "$build/pnr/$unit.log" 2>&1; then
    result=pass
  else
    result=fail
    failed=1
  fi
  row=$(grep -A1 "^unit" "$build/pnr/$unit.log" | tail -1)
  [ -n "$row" ] || row="$unit	no figures"
  printf "%s\t%s\n" "$row" "$result" >> "$summary"
  echo "pnr_units: $(date -u +%H:%M) $unit $result"
  grep "pnr_check:" "$build/pnr/$unit.log"
done
exit $failed
