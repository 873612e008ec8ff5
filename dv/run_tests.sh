#!/usr/bin/env bash
# Builds every bench named in dv/tests.list, runs its tests and prints one line per test.
set -u
cd "$(dirname "$0")/.."
list=dv/tests.list
known=dv/known_issues.list
jobs=${JOBS:-2}
passed=0
failed=0
known_failed=0
declare -A built

is_known() {
  grep -qE "^$1[[:space:]]+$2[[:space:]]" "$known" 2>/dev/null
}

while read -r bench test seed args; do
  case "$bench" in ''|\#*) continue ;; esac
  if [ -n "${BENCHES:-}" ] && ! grep -qw "$bench" <<<"$BENCHES"; then
    continue
  fi
  if [ -z "${built[$bench]:-}" ]; then
    if make -s bench BENCH="$bench" JOBS="$jobs" >"build/bench_$bench.log" 2>&1; then
      built[$bench]=ok
    else
      built[$bench]=fail
      echo "build of bench $bench failed, see build/bench_$bench.log"
    fi
  fi
  log="build/tb_$bench/$test.$seed.log"
  if [ "${built[$bench]}" = ok ]; then
    timeout 600 "build/tb_$bench/Vtb" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
      "+verilator+rand+reset+2" $args >"$log" 2>&1
    rc=$?
  else
    rc=99
  fi
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then
    passed=$((passed + 1))
    echo "PASS $bench $test seed=$seed"
  elif is_known "$bench" "$test"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $bench $test seed=$seed (listed known issue, rc=$rc)"
  else
    failed=$((failed + 1))
    echo "FAIL $bench $test seed=$seed (rc=$rc, log $log)"
    tail -n 5 "$log" 2>/dev/null | sed 's/^/  /'
  fi
done <"$list"

echo "known issues failing: $known_failed"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
