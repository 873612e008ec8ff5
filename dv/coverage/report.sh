#!/usr/bin/env bash
# Merges the coverage counts of the last test run and checks lines, branches and cover points.
set -u
cd "$(dirname "$0")/../.."
data=${COVERAGE_DATA:-build/coverage}
threshold=90
exclusions=dv/coverage/exclusions.txt
points=dv/coverage/cover_points.txt

fail() {
  echo "FAIL coverage lines: $1"
  echo "FAIL coverage branches: $1"
  echo "FAIL coverage cover points: $1"
  echo "coverage: 0 passed, 3 failed"
  exit 1
}

for tool in verilator_coverage lcov python3; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool is missing"
done
shopt -s nullglob
runs=("$data"/tests/*.dat)
[ ${#runs[@]} -gt 0 ] || fail "no coverage data in $data/tests, run make test first"
tests=$(awk '$1 !~ /^#/ && NF >= 3' "${TEST_LIST:-dv/tests.list}" | wc -l)
[ ${#runs[@]} -eq "$tests" ] || echo "note: ${#runs[@]} data files for $tests test lines"

# MERGE
verilator_coverage --write "$data/merged.dat" "${runs[@]}" >"$data/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge, see $data/merge.log"
python3 dv/coverage/coverage.py source --data "$data/merged.dat" --output "$data/instances.dat" &&
  verilator_coverage --write "$data/source.dat" "$data/instances.dat" >>"$data/merge.log" 2>&1 ||
  fail "verilator_coverage could not sum the instances, see $data/merge.log"
verilator_coverage --write-info "$data/merged.info" "$data/source.dat" >>"$data/merge.log" 2>&1 ||
  fail "verilator_coverage could not write the trace, see $data/merge.log"
rm -rf "$data/annotate"
verilator_coverage --annotate "$data/annotate" --annotate-min 1 "$data/merged.dat" >>"$data/merge.log" 2>&1

# EXCLUSIONS
status=0
echo "coverage of rtl/*.sv from ${#runs[@]} tests, exclusions of $exclusions:"
python3 dv/coverage/coverage.py exclude --info "$data/merged.info" --exclusions "$exclusions" \
  --output "$data/rtl.info" || status=1

# PER FILE AND TOTAL
lcov --list "$data/rtl.info" --branch-coverage --quiet 2>&1 | grep -E "^[a-z_0-9./]+ *\||^ *Total:|Rate" |
  tee "$data/files.txt"
lcov --summary "$data/rtl.info" --branch-coverage >"$data/summary.txt" 2>&1
passed=0
failed=0
for kind in lines branches; do
  figures=$(grep -E "^ *$kind\.+:" "$data/summary.txt" | sed -E 's/.*\(([0-9]+) of ([0-9]+).*/\1 \2/')
  if ! grep -qE "^[0-9]+ [0-9]+$" <<<"$figures"; then
    echo "FAIL coverage $kind: no figure from lcov, see $data/summary.txt"
    failed=$((failed + 1))
    continue
  fi
  read -r hit total <<<"$figures"
  percent=$(awk -v h="$hit" -v t="$total" 'BEGIN { printf "%.1f", t ? 100 * h / t : 0 }')
  if [ "$total" -gt 0 ] && [ $((hit * 100)) -ge $((total * threshold)) ]; then
    echo "PASS coverage $kind: $percent% ($hit of $total), threshold $threshold%"
    passed=$((passed + 1))
  else
    echo "FAIL coverage $kind: $percent% ($hit of $total), threshold $threshold%"
    failed=$((failed + 1))
  fi
done
for file in rtl/*.sv; do
  grep -qxF "SF:$file" "$data/rtl.info" || echo "  $file has no coverage points"
done
python3 dv/coverage/coverage.py uncovered --info "$data/rtl.info" --output "$data/uncovered.txt"

# COVER POINTS
echo "cover points of $points (hits over all instances):"
if python3 dv/coverage/coverage.py points --data "$data/merged.dat" --points "$points"; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi
if [ $status -ne 0 ]; then
  echo "FAIL coverage exclusions: a row of $exclusions does not apply"
  failed=$((failed + 1))
fi
echo "coverage: $passed passed, $failed failed (annotated sources in $data/annotate, uncovered lines in $data/uncovered.txt)"
[ $failed -eq 0 ]
