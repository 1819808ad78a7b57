#!/usr/bin/env bash
# Layouts of several units, one after another
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${BUILD:-$root/build}")
list=$root/syn/pnr_units.txt
target=pnr
if [ "${SYNTH_ONLY:-0}" = 1 ]; then
  target=pnr-synth
fi
summary=$build/$target/summary.tsv
mkdir -p "$build/$target"
failed=0

# read the list of layouts, each a module, a build and, for a part, the unit it belongs to
declare -A sizes
split_units=""
order=()
while read -r unit size part_of extra || [ -n "$unit" ]; do
  case $unit in
    '' | '#'*) continue ;;
  esac
  if [ -z "$size" ] || [ -n "$extra" ]; then
    echo "pnr_units: $list has a line that is not a module, a build and a unit: $unit $size $part_of $extra"
    exit 1
  fi
  sizes[$unit]=$size
  order+=("$unit")
  [ -z "$part_of" ] || split_units+=" $part_of"
done < "$list"

# check that every module of krn_tm is in at least one layout of the list
if [ -z "${UNITS:-}" ]; then
  command -v slang > /dev/null || { echo "pnr_units: slang not found"; exit 1; }
  make -s -C "$root" BUILD="$build" "$build/reduced.f" || exit 1
  modules() {
    local files=$root/rtl/$2.f
    [ "$2" = reduced ] && files=$build/reduced.f
    KRN_ROOT=$root slang -q -Wunconnected-port -Werror=unconnected-port -f "$files" -DSYNTHESIS -DKRN_RAM_MACROS "$root"/dv/macros/*.sv "$root"/syn/blocks/*.sv \
      --top "$1" --Mmodule "$build/$target/$1.deps" --depfile-trim || return 1
    sed -n 's#^\(.*/\)\{0,1\}rtl/[a-z]*/\(krn_[a-z_0-9]*\)\.sv$#\2#p' "$build/$target/$1.deps"
  }
  top_modules=$(modules krn_tm small) || { echo "pnr_units: krn_tm does not elaborate"; exit 1; }
  case " $(echo $top_modules) " in
    *" krn_tm "*) ;;
    *) echo "pnr_units: the file list of krn_tm from slang does not name krn_tm"; exit 1 ;;
  esac
  laid_out=""
  for unit in "${order[@]}"; do
    names=$(modules "$unit" "${sizes[$unit]}") || { echo "pnr_units: $unit does not elaborate"; exit 1; }
    laid_out+=" $(echo $names)"
  done
  missing=0
  for module in $top_modules; do
    case " $laid_out " in
      *" $module "*) continue ;;
    esac
    case " krn_tm krn_pkg krn_csr_pkg " in
      *" $module "*) continue ;;
    esac
    case " $split_units " in
      *" $module "*) echo "pnr_units: $module is laid out in parts, and its own logic in none" ;;
      *) echo "pnr_units: $module is in no layout" ;;
    esac
    missing=1
  done
  [ $missing = 0 ] || exit 1
  echo "pnr_units: every other module of krn_tm is in at least one layout"
fi
if [ "${CHECK_ONLY:-0}" = 1 ]; then
  exit 0
fi

# check the selection
units=${UNITS:-${order[*]}}
for unit in $units; do
  if [ -z "${sizes[$unit]:-}" ]; then
    echo "pnr_units: $unit is not in $list"
    exit 1
  fi
done
echo "pnr_units: $target of $(echo $units | wc -w) units, rows in $summary"
rm -f "$summary"
failed_units=""

# run each unit and keep its row
for unit in $units; do
  echo "pnr_units: $(date -u +%H:%M) starting $unit (${sizes[$unit]} build)"
  log=$build/$target/$unit.log
  if make -C "$root" "$target" UNIT="$unit" PNR_BUILD="${sizes[$unit]}" BUILD="$build" \
    ${PNR_CORES:+PNR_CORES=$PNR_CORES} > "$log" 2>&1; then
    result=pass
  else
    result=fail
    failed=1
    failed_units+=" $unit"
  fi
  header=$(grep -m1 "^unit	" "$log")
  row=$(grep -A1 "^unit	" "$log" | tail -1)
  if [ -z "$header" ] || [ "$row" = "$header" ]; then
    row="$unit	no figures"
  elif [ ! -s "$summary" ]; then
    printf "%s\tbuild\tresult\n" "$header" > "$summary"
  fi
  printf "%s\t%s\t%s\n" "$row" "${sizes[$unit]}" "$result" >> "$summary"
  echo "pnr_units: $(date -u +%H:%M) $unit $result"
  grep "pnr_check:" "$log"
done

# give the verdict of the whole run
if [ $failed = 0 ]; then
  echo "pnr_units: PASS, every one of the $(echo $units | wc -w) units passed $target"
else
  echo "pnr_units: FAIL,$failed_units failed $target"
fi
exit $failed
