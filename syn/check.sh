#!/usr/bin/env bash
# Runs lint, elab, the formal proofs, test and the planted faults of the units whose tests pass, and sums their results.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
log=build/check.log
mutant_log=build/check_mutants.log
jobs=${JOBS:-$(nproc)}
mutant_jobs=${MUTANT_JOBS:-$jobs}
: >"$log"

# PLANTED FAULTS
# The planted faults build their own copies, so they run beside lint, elab and test. Both pools
# take every core, and the faults keep them busy once the tests are done.
JOBS=$mutant_jobs bash dv/mutants/run_mutants.sh >"$mutant_log" 2>&1 &
mutant_pid=$!

# LINT, ELAB AND TEST
bash syn/lint.sh 2>&1 | tee -a "$log"
bash syn/elab.sh 2>&1 | tee -a "$log"
bash dv/formal/run_formal.sh 2>&1 | tee -a "$log"
JOBS=$jobs bash dv/run_tests.sh 2>&1 | tee -a "$log"

wait "$mutant_pid"
tee -a "$log" <"$mutant_log"

# SUMS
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
