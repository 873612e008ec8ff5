#!/usr/bin/env bash
# Plants each fault of dv/mutants/mutants.tsv in a copy of the tree and runs the test that should catch it.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt
waivers=dv/mutants/waivers.tsv
work=build/mutants
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
max_waivers=2

# COMPILER CACHE
# A planted fault changes one module, so most C++ files of its bench match the unchanged build and come
# from the cache. Paths below the tree are hashed relative to it, so every copy shares the entries.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$root/build/ccache
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
fi

# ROW ACCESS
row_field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column; exit }' "$root/$table"
}

# A test named test@seed runs the line of dv/tests.list with that seed, otherwise its first line.
test_line() {
  local name=${2%@*} seed=
  [ "$name" != "$2" ] && seed=${2##*@}
  awk -v bench="$1" -v test="$name" -v seed="$seed" \
    '$1 == bench && $2 == test && (seed == "" || $3 == seed) { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' \
    "$root/dv/tests.list"
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -a "$root/rtl" "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$1/"
}

# A test counts as passed with exit code 0 and a line starting with PASS.
run_test() {
  local dir=$1 bench=$2 test=$3 seed=$4 args=$5 log=$6
  (cd "$dir" && timeout "$limit" "build/tb_$bench/Vtb" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
    "+verilator+rand+reset+2" $args) >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo TIMEOUT
  elif [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then
    echo PASS
  else
    echo "FAIL rc=$rc"
  fi
}

# UNMUTATED RUN
# Each named test first runs on the unchanged RTL, so that a kill means the fault was seen. Every row
# of a bench waits for its unchanged build, so that build compiles on the bench's share of the pool by
# its rows (at least one core), and its tests are pool jobs of their own instead of a queue behind the
# build. Giving each build every core would start about six times JOBS compilers at once.
run_base() {
  local bench=$1 dir=$work/base_$1 rows=0 total=0 id share
  for id in $MUTANT_IDS; do
    total=$((total + 1))
    [ "$(row_field "$id" 8)" = "$bench" ] && rows=$((rows + 1))
  done
  share=$(((jobs * rows + total - 1) / total))
  [ "$share" -ge 1 ] || share=1
  copy_tree "$dir"
  if ! (cd "$dir" && make -s bench BENCH="$bench" JOBS="$share" BUILD=build COVERAGE=0) >"$dir/build.log" 2>&1; then
    echo "NOBUILD" >"$dir/result"
    return
  fi
  echo "built" >"$dir/result"
}

run_base_test() {
  local bench=$1 test=$2 dir=$work/base_$1 entry seed args
  while [ ! -e "$dir/result" ]; do
    sleep 5
  done
  if [ "$(cat "$dir/result")" != built ]; then
    echo "$test NOBUILD" >"$dir/$test.result"
    return
  fi
  entry=$(test_line "$bench" "$test")
  [ -n "$entry" ] || return
  read -r seed args <<<"$entry"
  echo "$test $(run_test "$dir" "$bench" "${test%@*}" "$seed" "$args" "$dir/$test.log")" >"$dir/$test.result"
}

base_tests() {
  for id in $MUTANT_IDS; do
    [ "$(row_field "$id" 8)" = "$1" ] && row_field "$id" 9
  done | sort -u
}

# ONE MUTANT
run_one() {
  local id=$1 dir=$work/$1
  local unit file line old new bench test
  unit=$(row_field "$id" 2)
  file=$(row_field "$id" 3)
  line=$(row_field "$id" 4)
  old=$(row_field "$id" 6)
  new=$(row_field "$id" 7)
  bench=$(row_field "$id" 8)
  test=$(row_field "$id" 9)
  copy_tree "$dir"

  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
# A line that moved with edits above it is found again by its text, when that text is unique.
if number > len(lines) or lines[number - 1].strip() != old:
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
EOF
    echo "GONE $id $unit $file:$line (old text not on that line and not unique elsewhere)" >"$dir/result"
    return
  fi

  local entry seed args
  entry=$(test_line "$bench" "$test")
  if [ "$test" = "-" ] || [ -z "$entry" ]; then
    echo "NOTEST $id $unit $bench $test (no such line in dv/tests.list)" >"$dir/result"
    return
  fi
  read -r seed args <<<"$entry"

  # In the pool a row builds after its bench's unchanged build, so that it takes the files the fault
  # leaves alone from the compiler cache instead of compiling the whole bench beside it.
  while [ -n "${WAIT_FOR_BASE:-}" ] && [ ! -e "$work/base_$bench/result" ]; do
    sleep 5
  done
  if ! (cd "$dir" && make -s bench BENCH="$bench" JOBS=1 BUILD=build COVERAGE=0) >"$dir/build.log" 2>&1; then
    echo "NOBUILD $id $unit $bench (see $dir/build.log)" >"$dir/result"
    return
  fi
  local outcome
  outcome=$(run_test "$dir" "$bench" "${test%@*}" "$seed" "$args" "$dir/test.log")
  case "$outcome" in
    PASS) echo "SURVIVED $id $unit $bench $test seed=$seed" ;;
    TIMEOUT) echo "TIMEOUT $id $unit $bench $test seed=$seed (wall clock, not a kill)" ;;
    *) echo "KILLED $id $unit $bench $test seed=$seed ($outcome)" ;;
  esac >"$dir/result"
}

case "${1:-}" in
  --one)
    run_one "$2"
    exit 0
    ;;
  --base)
    run_base "$2"
    exit 0
    ;;
  --base-test)
    run_base_test "$2" "$3"
    exit 0
    ;;
esac

# SELECTION
# Rows run when their unit is listed in ci_units.txt, or when their ids are given as arguments.
mkdir -p "$work"
all_ids=$(awk -F'\t' 'NR > 2 && $1 != "" { print $1 }' "$table")
if [ $# -gt 0 ]; then
  selected="$*"
else
  selected=""
  for id in $all_ids; do
    unit=$(row_field "$id" 2)
    if grep -qxF "$unit" <(sed 's/#.*//; s/[[:space:]]//g' "$units" 2>/dev/null); then
      selected="$selected $id"
    fi
  done
fi
waiting=""
for id in $all_ids; do
  case " $selected " in *" $id "*) ;; *) waiting="$waiting $id" ;; esac
done
[ -z "$waiting" ] || echo "not in CI yet:$waiting"

waiver_count=$(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$waivers" 2>/dev/null | wc -l)
status=0
if [ "$waiver_count" -gt $max_waivers ]; then
  echo "FAIL $waivers lists $waiver_count waivers, at most $max_waivers are allowed"
  status=1
fi

# RUNS
# The unchanged runs and the planted faults share one pool, in the order builds, rows, unchanged
# tests, which is longest first. Rows of the bench with the most rows go first, since that bench is
# the largest build in practice and its rows form the long tail otherwise.
export MUTANT_IDS="$selected"
export WAIT_FOR_BASE=1
rm -f "$work"/base_*/result "$work"/base_*/*.result
benches=$(for id in $selected; do row_field "$id" 8; done | sort | uniq -c | sort -k1,1nr | awk '{ print $2 }')
{
  for bench in $benches; do
    echo "--base $bench"
  done
  for bench in $benches; do
    for id in $selected; do
      [ "$(row_field "$id" 8)" = "$bench" ] && echo "--one $id"
    done
  done
  for bench in $benches; do
    for test in $(base_tests "$bench"); do
      echo "--base-test $bench $test"
    done
  done
} | xargs -P "$jobs" -L 1 bash "$0"

# RESULTS
passed=0
failed=0
for id in $selected; do
  bench=$(row_field "$id" 8)
  test=$(row_field "$id" 9)
  result=$(cat "$work/$id/result" 2>/dev/null || echo "NOBUILD $id (no result)")
  base=$(cat "$work/base_$bench"/*.result 2>/dev/null)
  kind=${result%% *}
  if [ "$kind" = KILLED ] && ! grep -q "^$test PASS$" <<<"$base"; then
    result="BASEFAIL $id $bench $test fails on the unchanged RTL, so its kill does not count"
    kind=BASEFAIL
  fi
  if [ "$kind" = SURVIVED ] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' \
    "$waivers" 2>/dev/null; then
    reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2; exit }' "$waivers")
    result="WAIVED ${result#SURVIVED } ($reason)"
    kind=WAIVED
  fi
  echo "$result"
  case "$kind" in
    KILLED | WAIVED) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  if [ "${UPDATE:-0}" = 1 ]; then
    awk -F'\t' -v OFS='\t' -v id="$id" -v value="$(tr '[:upper:]' '[:lower:]' <<<"$kind")" \
      '$1 == id { $10 = value } { print }' "$table" >"$work/table.tmp" && mv "$work/table.tmp" "$table"
  fi
done

echo "mutants: $passed passed, $failed failed"
[ $failed -eq 0 ] && exit $status
exit 1
