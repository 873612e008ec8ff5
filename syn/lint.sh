#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build, and Verible's format of every RTL file.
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

# FORMAT
# A file that verible-verilog-format would change fails, so the RTL stays in one format.
if ! command -v verible-verilog-format >/dev/null 2>&1; then
  echo "FAIL lint format: verible-verilog-format not found"
  status=1
else
  unformatted=0
  for file in rtl/*.sv; do
    if ! verible-verilog-format "$file" 2>/dev/null | cmp -s - "$file"; then
      echo "FAIL lint format $file: verible-verilog-format would change it"
      unformatted=1
    fi
  done
  if [ $unformatted -eq 0 ]; then
    echo "PASS lint format rtl/*.sv"
  else
    status=1
  fi
fi
exit $status
