#!/usr/bin/env bash
# Yosys reads each shipped build and fails on a latch, a combinational loop, an undriven or a multiply
# driven net.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
export TMPDIR=/tmp
status=0
for top in $(cat syn/builds.txt); do
  log="build/elab_$top.log"
  if yosys -q -l "$log" -p "
      read_slang --top $top -f rtl/$top.f
      hierarchy -check -top $top
      proc
      opt_clean
      check -assert -noinit
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*
    " >/dev/null 2>&1; then
    echo "PASS elab $top"
  else
    echo "FAIL elab $top (see $log)"
    grep -iE "error|warning|latch|loop|driver" "$log" | head -n 20
    status=1
  fi
done
exit $status
