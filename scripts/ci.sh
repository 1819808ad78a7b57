#!/usr/bin/env bash
# Lint, then elaboration, formal proofs, mutants and tests side by side
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p build/logs

echo "ci: lint"
make -s lint || exit 1

echo "ci: formal, then elab and mutants, in the background, tests in the foreground"
make -s formal > build/logs/formal.log 2>&1 &
formal_pid=$!
# The large elaboration and the mutant proofs need several GB each, so they run one after
# the other to keep the machine out of memory.
rm -f build/logs/elab.status build/logs/mutants.status
(make -s elab > build/logs/elab.log 2>&1
 echo $? > build/logs/elab.status
 MUTANT_JOBS=3 make -s mutants > build/logs/mutants.log 2>&1
 echo $? > build/logs/mutants.status) &
serial_pid=$!

make -s test
test_status=$?
make -s coverage
coverage_status=$?

wait $formal_pid
formal_status=$?
echo "ci: formal log"
cat build/logs/formal.log
wait $serial_pid
elab_status=$(cat build/logs/elab.status 2> /dev/null || echo 1)
echo "ci: elab log"
cat build/logs/elab.log
mutants_status=$(cat build/logs/mutants.status 2> /dev/null || echo 1)
echo "ci: mutants log"
cat build/logs/mutants.log 2> /dev/null || echo "ci: no mutants log"

echo "ci: test $test_status, coverage $coverage_status, elab $elab_status, formal $formal_status, mutants $mutants_status"
[ $test_status -eq 0 ] && [ $coverage_status -eq 0 ] && [ $elab_status -eq 0 ] && [ $formal_status -eq 0 ] && [ $mutants_status -eq 0 ]
