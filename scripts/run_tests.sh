#!/usr/bin/env bash
# Run every unit and top-level test and count the results
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
seed=${SEED:-1}

# tests named in the Failing tests section of the known-issues list
failing_section() {
  awk '/^Failing tests$/ { inside = 1; getline; next }
       inside && /^-+$/ { exit }
       inside && NR > 1 { print prev }
       { prev = $0 }' doc/known_issues.rst
}
[ -f doc/known_issues.rst ] || { echo "test: doc/known_issues.rst missing"; exit 1; }
known=$(failing_section | grep -oE '``(unit|top)-[A-Za-z0-9_]+``' | tr -d '`' | sort -u)

tests=()
for dir in dv/unit/*/; do
  tests+=("unit-$(basename "$dir")")
done
for name in $(make -s print-top-tests 2>/dev/null); do
  tests+=("top-$name")
done

passed=0
failed=0
expected=0
mkdir -p build/logs
for test in "${tests[@]}"; do
  echo "test: $test (seed $seed)"
  if make -s "$test" SEED="$seed" > "build/logs/$test.log" 2>&1 && grep -q '^PASS' "build/logs/$test.log"; then
    result=pass
  else
    result=fail
  fi
  if grep -qx "$test" <<< "$known"; then
    if [ "$result" = pass ]; then
      echo "test: $test passed but is listed as a known issue; remove it from doc/known_issues.rst"
      failed=$((failed + 1))
    else
      echo "test: $test failed as listed in doc/known_issues.rst"
      expected=$((expected + 1))
    fi
  elif [ "$result" = pass ]; then
    grep -E '^(measure|target):' "build/logs/$test.log" || true
    echo "test: $test passed"
    passed=$((passed + 1))
  else
    tail -20 "build/logs/$test.log"
    echo "test: $test FAILED"
    failed=$((failed + 1))
  fi
done

echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
