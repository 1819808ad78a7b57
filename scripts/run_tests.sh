#!/usr/bin/env bash
# Run every unit and top-level test and count the results
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
seed=${SEED:-1}
build=${BUILD:-build}
jobs=${TEST_JOBS:-3}
logs=$build/logs
mkdir -p "$logs"

# tests named in the Failing tests section of the known-issues list
[ -f doc/known_issues.rst ] || { echo "test: doc/known_issues.rst missing"; exit 1; }
source scripts/known_issues.sh
known=$(known_names "Failing tests" '(unit|top)-[A-Za-z0-9_]+')

tests=()
for dir in dv/unit/*/; do
  tests+=("unit-$(basename "$dir")")
done
small_tests=()
large_tests=()
for name in $(make -s print-top-tests BUILD="$build" 2>/dev/null); do
  case $name in
    large_*) large_tests+=("top-$name") ;;
    *) small_tests+=("top-$name") ;;
  esac
done
[ ${#small_tests[@]} -gt 0 ] || { echo "test: no top-level test listed"; exit 1; }

# Start the large testbench build early, because it takes longest
echo "test: building the large top-level testbench in the background"
rm -f "$logs/build-large.status" "$logs/build-large.seconds" "$logs/build-small.seconds"
for test in "${tests[@]}" "${small_tests[@]}" "${large_tests[@]}"; do
  rm -f "$logs/$test.seconds"
done
(start=$(date +%s)
 make -s "$build/top/large/Vtb" BUILD="$build" > "$logs/build-large.log" 2>&1
 status=$?
 echo $(($(date +%s) - start)) > "$logs/build-large.seconds"
 echo $status > "$logs/build-large.status") &
large_build=$!

# Stop the large build and everything under it when the run ends early
stop_tree() {
  local child
  for child in $(pgrep -P "$1"); do
    stop_tree "$child"
  done
  kill "$1" 2> /dev/null
}
trap 'stop_tree "$large_build"' INT TERM

echo "test: building the small top-level testbench"
start=$(date +%s)
if ! make -s "$build/top/small/Vtb" BUILD="$build" > "$logs/build-small.log" 2>&1; then
  cat "$logs/build-small.log"
  echo "test: small testbench build FAILED, so the large build is stopped"
  stop_tree "$large_build"
  wait "$large_build"
  exit 1
fi
echo $(($(date +%s) - start)) > "$logs/build-small.seconds"

# Run one test and leave its verdict beside its log
run_one() {
  local test=$1
  local start
  start=$(date +%s)
  if make -s "$test" SEED="$seed" BUILD="$build" > "$logs/$test.log" 2>&1 \
    && grep -q '^PASS' "$logs/$test.log"; then
    echo pass > "$logs/$test.result"
  else
    echo fail > "$logs/$test.result"
  fi
  echo $(($(date +%s) - start)) > "$logs/$test.seconds"
  echo "test: $test finished after $(cat "$logs/$test.seconds") s"
}

# Order the large tests longest first, so that the short ones fill in beside them at the end
longest=(top-large_dcqcn top-large_mesh top-large_uniform top-large_throughput top-large_mesh69)
large_order=()
for test in "${longest[@]}"; do
  printf '%s\n' "${large_tests[@]}" | grep -qx "$test" && large_order+=("$test")
done
for test in "${large_tests[@]}"; do
  printf '%s\n' "${longest[@]}" | grep -qx "$test" || large_order+=("$test")
done

# Run every test, a few at a time beside the large build. Once the large
# testbench is built, its tests take the next free places, because they are
# the longest.
waiting=("${tests[@]}" "${small_tests[@]}")
waiting_large=("${large_order[@]}")
pids=()
while [ ${#waiting[@]} -gt 0 ] || [ ${#waiting_large[@]} -gt 0 ]; do
  while [ "$(jobs -rp | grep -cvx "$large_build")" -ge "$jobs" ]; do
    wait -n
  done

  # pick the next test, a large one first if its testbench is ready
  if [ ${#waiting_large[@]} -gt 0 ] && [ -f "$logs/build-large.status" ]; then
    if [ "$(cat "$logs/build-large.status")" != 0 ]; then
      cat "$logs/build-large.log"
      echo "test: large testbench build FAILED, so its tests are not run"
      for test in "${waiting_large[@]}"; do
        echo "large testbench build failed, see $logs/build-large.log" > "$logs/$test.log"
        echo fail > "$logs/$test.result"
      done
      waiting_large=()
      continue
    fi
    test=${waiting_large[0]}
    waiting_large=("${waiting_large[@]:1}")
  elif [ ${#waiting[@]} -gt 0 ]; then
    test=${waiting[0]}
    waiting=("${waiting[@]:1}")
  else
    if [ -z "${told_waiting:-}" ]; then
      echo "test: waiting for the large top-level testbench"
      told_waiting=1
    fi
    sleep 5
    continue
  fi

  rm -f "$logs/$test.result"
  echo "test: $test (seed $seed)"
  run_one "$test" &
  pids+=($!)
done
wait "${pids[@]}"
wait "$large_build"

# Count the results in list order
passed=0
failed=0
expected=0
for test in "${tests[@]}" "${small_tests[@]}" "${large_tests[@]}"; do
  result=$(cat "$logs/$test.result" 2>/dev/null || echo fail)
  if grep -qx "$test" <<< "$known"; then
    if [ "$result" = pass ]; then
      echo "test: $test passed but is listed as a known issue; remove it from doc/known_issues.rst"
      failed=$((failed + 1))
    else
      echo "test: $test failed as listed in doc/known_issues.rst"
      expected=$((expected + 1))
    fi
  elif [ "$result" = pass ]; then
    grep -E '^(measure|target):' "$logs/$test.log" || true
    echo "test: $test passed"
    passed=$((passed + 1))
  else
    tail -20 "$logs/$test.log"
    echo "test: $test FAILED"
    failed=$((failed + 1))
  fi
done

# Print the wall time of the builds and of each test
echo "test: wall time (min:s)"
for step in build-small build-large "${tests[@]}" "${small_tests[@]}" "${large_tests[@]}"; do
  if [ -f "$logs/$step.seconds" ]; then
    seconds=$(cat "$logs/$step.seconds")
    printf "test: %-32s %3d:%02d\n" "$step" $((seconds / 60)) $((seconds % 60))
  else
    printf "test: %-32s not run\n" "$step"
  fi
done
seconds=$SECONDS
printf "test: %-32s %3d:%02d\n" total $((seconds / 60)) $((seconds % 60))

echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
