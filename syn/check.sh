#!/usr/bin/env bash
# Runs lint, elab and test and sums their result lines.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
log=build/check.log
: >"$log"
bash syn/lint.sh 2>&1 | tee -a "$log"
bash syn/elab.sh 2>&1 | tee -a "$log"
JOBS=${JOBS:-4} bash dv/run_tests.sh 2>&1 | tee -a "$log"
passed=$(grep -cE "^PASS " "$log")
failed=$(grep -cE "^FAIL |^build of bench" "$log")
echo "check: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
