#!/usr/bin/env bash
# Runs lint, elab, the formal proofs, test, coverage and the planted faults of the units whose tests pass, and sums their results.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
log=build/check.log
jobs=${JOBS:-$(nproc)}
mutant_jobs=${MUTANT_JOBS:-$jobs}
formal_jobs=${FORMAL_JOBS:-2}
: >"$log"
check_start=$(date +%s)

# ONE PHASE
# A phase writes build/check_<phase>.log and its wall time. A phase that exits non-zero with neither a
# FAIL line nor its summary line gets a FAIL line, so that a crash or a missing tool never passes.
phase() {
  local name=$1 start rc
  shift
  start=$(date +%s)
  "$@" >"build/check_$name.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] && ! grep -qE "^FAIL |^$name: [0-9]+ passed, [0-9]+ failed" "build/check_$name.log"; then
    echo "FAIL $name: exit code $rc without a verdict line" >>"build/check_$name.log"
  fi
  echo "$(($(date +%s) - start))" >"build/check_$name.time"
}

report() {
  tee -a "$log" <"build/check_$1.log"
}

rm -f build/check_*.log build/check_*.time

# PLANTED FAULTS
# The planted faults build their own copies and keep the cores busy, so they run at the lowest
# priority from the start and take only the cycles the test pool leaves idle. Each bench's unchanged
# build compiles on every core, because all rows of that bench wait for it.
phase mutants nice -n 19 env JOBS="$mutant_jobs" bash dv/mutants/run_mutants.sh &
mutant_pid=$!

# LINT, ELAB AND FORMAL
# These run beside the bench builds, which cannot use every core at once. A proof runs its base case
# and its induction as two processes, so two proofs at a time take two to four cores.
phase lint bash syn/lint.sh &
lint_pid=$!
phase elab bash syn/elab.sh &
elab_pid=$!
phase formal env FORMAL_JOBS="$formal_jobs" bash dv/formal/run_formal.sh &
formal_pid=$!

# TEST AND COVERAGE
# The benches are built once with coverage, and the test run writes the data the report reads. The
# test pool runs one step below normal priority, so that the proofs beside it keep their two cores
# and finish well inside their time limit.
phase test nice -n 5 env JOBS="$jobs" bash dv/run_tests.sh
phase coverage bash dv/coverage/report.sh

wait "$lint_pid" "$elab_pid" "$formal_pid"
for name in lint elab formal test coverage; do
  report "$name"
done
lint_test_wall=$(($(date +%s) - check_start))

wait "$mutant_pid"
report mutants

# TIMES
{
  echo "phase wall times (seconds, phases overlap):"
  for name in lint elab formal test coverage mutants; do
    printf '  %-17s %5s\n' "$name" "$(cat "build/check_$name.time" 2>/dev/null || echo '?')"
  done
  printf '  %-17s %5s\n' "lint to coverage" "$lint_test_wall"
  printf '  %-17s %5s\n' "check" "$(($(date +%s) - check_start))"
} | tee -a "$log"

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
