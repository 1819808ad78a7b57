#!/usr/bin/env bash
# Check the coverage left by make test
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=${BUILD:-build}
out=$build/coverage
waivers=dv/coverage_waivers.txt
line_goal=90
branch_goal=90

fail() {
  echo "coverage: $*"
  echo "coverage: FAILED"
  exit 1
}

command -v verilator_coverage > /dev/null || fail "verilator_coverage not found"
[ -f doc/known_issues.rst ] || fail "doc/known_issues.rst missing"
[ -f "$waivers" ] || fail "$waivers missing"
rm -rf "$out"
mkdir -p "$out"

# Take known failures from the known-issues list, as run_tests.sh does
source scripts/known_issues.sh
known=$(known_names "Failing tests" '(unit|top)-[A-Za-z0-9_]+')

# Collect one data file per test run
files=()
need() {
  local test=$1 file=$2
  if [ -f "$file" ]; then
    files+=("$file")
  elif grep -qx "$test" <<< "$known"; then
    echo "coverage: $test is a known failure and left no $file, so its run is not counted"
  else
    fail "$test left no $file; run make test BUILD=$build first"
  fi
}

for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  for b in $(cat "$dir/builds" 2> /dev/null || echo large); do
    need "unit-$unit" "$build/unit/$unit/$b/coverage.dat"
  done
done
top_tests=$(make -s print-top-tests BUILD="$build") || fail "cannot list the top-level tests"
[ -n "$top_tests" ] || fail "no top-level test listed"
# the large top-level build carries no coverage, see the Makefile
for name in $top_tests; do
  case $name in
    large_*) continue ;;
  esac
  need "top-$name" "$build/top/small/$name/coverage.dat"
done
echo "coverage: merging ${#files[@]} data files"
verilator_coverage -write "$out/all.dat" "${files[@]}" || fail "verilator_coverage could not merge the data files"

# Keep RTL lines and branches and the cover points, fold instances, apply waivers
python3 - "$out" "$waivers" "$root" << 'EOF' || fail "the filter step failed"
import fnmatch
import re
import sys

out, waiver_file, root = sys.argv[1:]

# Read the waivers, each a file pattern, a line, a range or the checks, and a reason
waivers = []
for number, text in enumerate(open(waiver_file), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    match = re.fullmatch(r"(rtl/\S+):(?:(\d+)(?:-(\d+))?|(checks))\s+(\S.*\S)", text)
    if not match or len(match.group(5).split()) < 3:
        sys.exit(f"coverage: waiver line {number} has no file, lines and written reason: {text}")
    first = int(match.group(2) or 0)
    last = int(match.group(3) or first)
    waivers.append({"pattern": match.group(1), "first": first, "last": last,
                    "checks": bool(match.group(4)), "text": text, "hits": 0})


# Find the lines between `ifndef SYNTHESIS and its `endif
check_lines = {}


def in_checks(path, line):
    if path not in check_lines:
        lines = set()
        start = None
        for number, text in enumerate(open(f"{root}/{path}"), 1):
            if re.match(r"\s*`ifndef\s+SYNTHESIS\b", text):
                start = number
            elif start and re.match(r"\s*`endif\b", text):
                lines.update(range(start, number + 1))
                start = None
        check_lines[path] = lines
    return line in check_lines[path]


def waived_by(waiver, path, line):
    if not fnmatch.fnmatch(path, waiver["pattern"]):
        return False
    if waiver["checks"]:
        return in_checks(path, line)
    return waiver["first"] <= line <= waiver["last"]


# Fold the instances of each RTL point into one point per source position
kept = []
waived = []
covers = []
records = open(f"{out}/all.dat").read().splitlines()
for text in records[1:]:
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        sys.exit(f"coverage: unparsed line in the merged data: {text[:120]}")
    fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")[1:])
    count = int(match.group(2))
    kind = fields.get("t")
    if kind == "user":
        covers.append((count, fields["h"].removeprefix("tb_top.cover_points.")))
        continue
    if kind not in ("line", "branch"):
        sys.exit(f"coverage: unexpected point type {kind}")
    path = fields["f"].removeprefix(root + "/")
    if not path.startswith("rtl/"):
        continue
    line = int(fields["l"])
    hit = [w for w in waivers if waived_by(w, path, line)]
    for waiver in hit:
        waiver["hits"] += 1
    if hit:
        waived.append(f"{path}:{line} {kind} {count}")
        continue
    module = path.rsplit("/", 1)[-1].removesuffix(".sv")
    fields["f"] = path
    fields["h"] = module
    fields["page"] = f"v_{kind}/{module}"
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
    kept.append(f"C '{key}' {count}")

stale = [w["text"] for w in waivers if w["hits"] == 0]
if stale:
    sys.exit("coverage: waivers that match no point: " + "; ".join(stale))
with open(f"{out}/rtl.dat", "w") as data:
    data.write(records[0] + "\n" + "\n".join(kept) + "\n")
with open(f"{out}/waived.txt", "w") as data:
    data.write("\n".join(waived) + "\n")
with open(f"{out}/cover_points.txt", "w") as data:
    data.write("".join(f"{count:8d} {name}\n" for count, name in sorted(covers, key=lambda c: c[1])))
print(f"coverage: {len(kept)} RTL points kept, {len(waived)} waived by {len(waivers)} waivers")
EOF
verilator_coverage -write "$out/rtl_merged.dat" "$out/rtl.dat" || fail "verilator_coverage could not fold instances"
verilator_coverage --report summary,hier "$out/rtl_merged.dat" > "$out/report.txt" \
  || fail "verilator_coverage could not report"

# Print each RTL module, then the totals
echo "coverage: RTL lines and branches per module"
awk '/^Design Unit Coverage Summary:/ { inside = 1; next }
     inside && /^  [^ ]/ { unit = $1 }
     inside && /^    (line|branch) / { kind = $1; text = $0; sub(/^ *[a-z]+ *: */, "", text)
                                         printf "  %-24s %-7s %s\n", unit, kind, text }' "$out/report.txt"

percent() {
  awk -v kind="$1" '/^Coverage Summary:/ { inside = 1; next }
                    inside && $1 == kind { sub("%", "", $3); print $3; exit }' "$out/report.txt"
}
line=$(percent line)
branch=$(percent branch)
[ -n "$line" ] || fail "no line figure in the report"
[ -n "$branch" ] || fail "no branch figure in the report"
echo "coverage: RTL lines $line% (goal $line_goal%), branches $branch% (goal $branch_goal%)"

# Print every cover point
echo "coverage: cover points (count, name)"
sed 's/^/  /' "$out/cover_points.txt"
missed=$(awk '$1 == 0' "$out/cover_points.txt" | wc -l)
total=$(wc -l < "$out/cover_points.txt")
[ "$total" -gt 0 ] || fail "no cover point found in the data"
echo "coverage: $((total - missed)) of $total cover points hit"

# Judge each goal, allowing the misses listed under Missed targets in the known-issues list
listed=$(known_names "Missed targets" 'cover(age)?-[A-Za-z0-9_]+')
status=0
judge() {
  local name=$1 met=$2 text=$3
  if [ "$met" = 1 ]; then
    if grep -qx "$name" <<< "$listed"; then
      echo "coverage: $name is met but listed as missed; remove it from doc/known_issues.rst"
      status=1
    fi
  elif grep -qx "$name" <<< "$listed"; then
    echo "coverage: $text, as listed in doc/known_issues.rst"
  else
    echo "coverage: $text"
    status=1
  fi
}
judge coverage-line "$(awk -v v="$line" -v g="$line_goal" 'BEGIN { print (v >= g) }')" \
  "RTL lines $line% below $line_goal%"
judge coverage-branch "$(awk -v v="$branch" -v g="$branch_goal" 'BEGIN { print (v >= g) }')" \
  "RTL branches $branch% below $branch_goal%"
while read -r count name; do
  judge "cover-$name" "$([ "$count" -gt 0 ] && echo 1 || echo 0)" "cover point $name never hit"
done < "$out/cover_points.txt"
[ "$status" -eq 0 ] && echo "coverage: passed" || echo "coverage: FAILED"
exit "$status"
