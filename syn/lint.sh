#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
status=0
for top in $(cat syn/builds.txt); do
  if verilator --lint-only -Wall --top-module "$top" syn/lint_waivers.vlt -f "rtl/$top.f"; then
    echo "PASS lint verilator $top"
  else
    echo "FAIL lint verilator $top"
    status=1
  fi
  if slang --top "$top" -f "rtl/$top.f" >"build/slang_$top.log" 2>&1; then
    echo "PASS lint slang $top"
  else
    echo "FAIL lint slang $top"
    tail -n 20 "build/slang_$top.log"
    status=1
  fi
done
exit $status
