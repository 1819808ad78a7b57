#!/usr/bin/env bash
# Lint, then elaboration, formal proofs, mutants and tests side by side
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p build/logs

echo "ci: lint"
make -s lint || exit 1

echo "ci: elab, formal and mutants in the background, tests in the foreground"
make -s elab > build/logs/elab.log 2>&1 &
elab_pid=$!
make -s formal > build/logs/formal.log 2>&1 &
formal_pid=$!
MUTANT_JOBS=3 make -s mutants > build/logs/mutants.log 2>&1 &
mutants_pid=$!

make -s test
test_status=$?
make -s coverage
coverage_status=$?

wait $elab_pid
elab_status=$?
echo "ci: elab log"
cat build/logs/elab.log
wait $formal_pid
formal_status=$?
echo "ci: formal log"
cat build/logs/formal.log
wait $mutants_pid
mutants_status=$?
echo "ci: mutants log"
cat build/logs/mutants.log

echo "ci: test $test_status, coverage $coverage_status, elab $elab_status, formal $formal_status, mutants $mutants_status"
[ $test_status -eq 0 ] && [ $coverage_status -eq 0 ] && [ $elab_status -eq 0 ] && [ $formal_status -eq 0 ] && [ $mutants_status -eq 0 ]
