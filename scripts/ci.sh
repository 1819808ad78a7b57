#!/usr/bin/env bash
# Lint, then elaboration, formal proofs, mutants and tests side by side
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
logs=build/logs
mkdir -p "$logs"
ci_start=$(date +%s)

# Run one step and leave its wall time in seconds beside its log
timed() {
  local step=$1
  shift
  local start
  local status
  start=$(date +%s)
  "$@"
  status=$?
  echo $(($(date +%s) - start)) > "$logs/$step.seconds"
  return $status
}

rm -f "$logs"/{lint,formal,elab,mutants,test,coverage}.seconds
echo "ci: lint"
timed lint make -s lint || exit 1

echo "ci: formal, then elab and mutants, in the background, tests in the foreground"
timed formal make -s formal > "$logs/formal.log" 2>&1 &
formal_pid=$!
# The large elaboration and the mutant proofs need several GB each, so they run one after
# the other to keep the machine out of memory.
rm -f "$logs/elab.status" "$logs/mutants.status"
(timed elab make -s elab > "$logs/elab.log" 2>&1
 echo $? > "$logs/elab.status"
 MUTANT_JOBS=3 timed mutants make -s mutants > "$logs/mutants.log" 2>&1
 echo $? > "$logs/mutants.status") &
serial_pid=$!

timed test make -s test
test_status=$?
timed coverage make -s coverage
coverage_status=$?

wait $formal_pid
formal_status=$?
echo "ci: formal log"
cat "$logs/formal.log"
wait $serial_pid
elab_status=$(cat "$logs/elab.status" 2> /dev/null || echo 1)
echo "ci: elab log"
cat "$logs/elab.log"
mutants_status=$(cat "$logs/mutants.status" 2> /dev/null || echo 1)
echo "ci: mutants log"
cat "$logs/mutants.log" 2> /dev/null || echo "ci: no mutants log"

# Print the wall time of each step in minutes and seconds
echo "ci: wall time of each step (min:s)"
for step in lint formal elab mutants test coverage; do
  if [ -f "$logs/$step.seconds" ]; then
    seconds=$(cat "$logs/$step.seconds")
    printf "ci: %-9s %3d:%02d\n" "$step" $((seconds / 60)) $((seconds % 60))
  else
    printf "ci: %-9s not run to its end\n" "$step"
  fi
done
seconds=$(($(date +%s) - ci_start))
printf "ci: %-9s %3d:%02d\n" total $((seconds / 60)) $((seconds % 60))

echo "ci: test $test_status, coverage $coverage_status, elab $elab_status, formal $formal_status, mutants $mutants_status"
[ $test_status -eq 0 ] && [ $coverage_status -eq 0 ] && [ $elab_status -eq 0 ] && [ $formal_status -eq 0 ] && [ $mutants_status -eq 0 ]
