#!/usr/bin/env bash
# Runs lint, elab, test and the planted faults of the units whose tests pass, and sums their results.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
log=build/check.log
: >"$log"
bash syn/lint.sh 2>&1 | tee -a "$log"
bash syn/elab.sh 2>&1 | tee -a "$log"
JOBS=${JOBS:-4} bash dv/run_tests.sh 2>&1 | tee -a "$log"
JOBS=${JOBS:-4} bash dv/mutants/run_mutants.sh 2>&1 | tee -a "$log"
bash dv/formal/run_formal.sh 2>&1 | tee -a "$log"
passed=$(grep -cE "^PASS " "$log")
failed=$(grep -cE "^FAIL |^build of bench" "$log")
mutant_line=$(grep -E "^mutants: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
if [ -z "$mutant_line" ]; then
  failed=$((failed + 1))
  echo "FAIL mutants: no summary line"
else
  passed=$((passed + $(sed -E 's/^mutants: ([0-9]+) passed.*/\1/' <<<"$mutant_line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$mutant_line")))
fi
echo "check: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
