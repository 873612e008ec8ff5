#!/usr/bin/env bash
# Builds the benches named in dv/tests.list in parallel, then runs the tests on every core. Each test
# writes its coverage counts to build/coverage/tests/ for dv/coverage/report.sh.
set -u
cd "$(dirname "$0")/.."
root=$PWD
list=${TEST_LIST:-dv/tests.list}
known=dv/known_issues.list
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-600}
out=build/tests
times=build/test_times.tsv
coverage=${COVERAGE:-1}
coverage_dir=build/coverage/tests

# COMPILER CACHE
# The Verilator runtime, the models and the common bench code are the same C++ in every bench, so they
# are compiled once, and a bench whose generated C++ has not changed comes from the cache. The planted
# faults share the cache.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$root/build/ccache
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
fi

# A line of the list names a bench and a test, and a third field seed=N limits it to that seed.
is_known() {
  awk -v bench="$1" -v test="$2" -v seed="seed=$3" \
    '$1 == bench && $2 == test && ($3 !~ /^seed=/ || $3 == seed) { found = 1 } END { exit !found }' \
    "$root/$known" 2>/dev/null
}

# Name of a line's run: the test, with its arguments joined on when it has any, so that the shards of
# one test keep their own log, coverage file and time.
run_name() {
  local test=$1 args=$2
  [ -z "$args" ] && echo "$test" && return
  echo "$test$(tr -s ' ' '_' <<<"$args" | tr '/' '-')"
}

# ONE TEST
# The result file holds the verdict line and the wall time; the same line goes to the terminal.
run_one() {
  local index=$1 bench test seed args name
  read -r bench test seed args < <(sed -n "${index}p" "$out/lines")
  name=$(run_name "$test" "$args")
  local log="build/tb_$bench/$name.$seed.log" rc start elapsed line shown="$test seed=$seed${args:+ $args}"
  start=$(date +%s)
  if [ "$(cat "$out/bench_$bench" 2>/dev/null)" = ok ]; then
    timeout "$limit" "build/tb_$bench/Vtb" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
      "+verilator+rand+reset+2" "+verilator+coverage+file+$coverage_dir/$bench.$name.$seed.dat" $args >"$log" 2>&1
    rc=$?
  else
    rc=99
    echo "bench $bench did not build, see build/bench_$bench.log" >"$log"
  fi
  elapsed=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then
    if is_known "$bench" "$test" "$seed"; then
      line="PASS $bench $shown (listed known issue now passes, remove its line)"
    else
      line="PASS $bench $shown"
    fi
  elif is_known "$bench" "$test" "$seed"; then
    line="KNOWN $bench $shown (listed known issue, rc=$rc)"
  else
    [ $rc -eq 124 ] && rc="124, time-out after $limit s"
    line="FAIL $bench $shown (rc=$rc, log $log)"$'\n'"$(tail -n 5 "$log" 2>/dev/null | sed 's/^/  /')"
  fi
  printf '%s\t%s\t%s\t%s\n' "$bench" "$name" "$seed" "$elapsed" >"$out/$index.time"
  printf '%s\n' "$line" >"$out/$index.result"
  printf '%s\n' "$line"
}

case "${1:-}" in
  --one)
    run_one "$2"
    exit 0
    ;;
esac

# SELECTION
rm -rf "$out" "$coverage_dir"
mkdir -p "$out" "$coverage_dir"
awk '$1 !~ /^#/ && NF >= 3' "$list" | while read -r bench test seed args; do
  if [ -n "${BENCHES:-}" ] && ! grep -qw "$bench" <<<"$BENCHES"; then
    continue
  fi
  echo "$bench $test $seed $args"
done >"$out/lines"
count=$(wc -l <"$out/lines")
benches=$(awk '!seen[$1]++ { print $1 }' "$out/lines")
bench_count=$(wc -w <<<"$benches")

# BUILDS
# One make pool of JOBS processes runs Verilator for every bench and compiles each bench as soon as its
# own C++ is written, so the compiles of the small benches fill the cores beside the large ones.
build_start=$(date +%s)
if [ "$bench_count" -gt 0 ]; then
  for bench in $benches; do
    rm -f "build/tb_$bench/Vtb"
  done
  make -s -k -j "$jobs" bench_build BENCHES="$(echo $benches)" JOBS="$jobs" COVERAGE="$coverage" >/dev/null 2>&1
fi
for bench in $benches; do
  if [ -x "build/tb_$bench/Vtb" ]; then
    echo ok >"$out/bench_$bench"
  else
    echo fail >"$out/bench_$bench"
    echo "build of bench $bench failed, see build/bench_$bench.log"
  fi
done
echo "benches built in $(($(date +%s) - build_start)) s"

# RUNS
# Tests start longest first by the times of the previous run, so that a long one does not start last.
# A line without a time starts first, in the order of the list, which puts the longest tests at its top.
awk -F'\t' 'FILENAME == ARGV[1] { time[$1 " " $2 " " $3] = $4; next }
  { split($0, field, " "); name = field[2]; args = ""
    for (i = 4; i in field; ++i) args = args (i > 4 ? "_" : "") field[i]
    gsub("/", "-", args); key = field[1] " " name args " " field[3]
    print (key in time ? time[key] : 100000), FNR }' \
  <(cat "$times" 2>/dev/null) "$out/lines" | sort -k1,1nr -k2,2n | awk '{ print $2 }' >"$out/order"
xargs -P "$jobs" -I{} bash "$0" --one {} <"$out/order"

# RESULTS
passed=0
failed=0
known_failed=0
for index in $(seq 1 "$count"); do
  result=$(head -n 1 "$out/$index.result" 2>/dev/null || echo "FAIL line $index (no result)")
  case "$result" in
    PASS*) passed=$((passed + 1)) ;;
    KNOWN*) known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
# Times of tests outside this run are kept for the next ordering.
awk -F'\t' 'FILENAME == ARGV[1] { seen[$1 " " $2 " " $3] = 1; print; next } !(($1 " " $2 " " $3) in seen)' \
  <(cat "$out"/*.time 2>/dev/null) <(cat "$times" 2>/dev/null) | sort -t$'\t' -k4,4nr >"$times.new"
mv "$times.new" "$times"
echo "slowest tests (seconds):"
cat "$out"/*.time 2>/dev/null | sort -t$'\t' -k4,4nr | head -n 5 | awk -F'\t' '{ printf "  %5d %s %s seed=%s\n", $4, $1, $2, $3 }'
echo "known issues failing: $known_failed"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
