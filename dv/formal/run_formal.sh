#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

build=build/formal
limit=${FORMAL_TIMEOUT:-240}
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp
mkdir -p "$build"

known=dv/formal/known_issues.list
missing=""
for tool in sby yosys yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || missing="$missing $tool"
done

# One proof is one task of a .sby file, named <file>_<task>. Arguments keep only the proofs whose
# name equals one of them or starts with it and an underscore (merge_order, merge_order_fate).
proofs=()
for file in dv/formal/*.sby; do
  for task in $(sed -n '/^\[tasks\]/,/^$/p' "$file" | grep -v '^\[' | grep -v '^$'); do
    name=$(basename "$file" .sby)_$task
    if [ $# -gt 0 ]; then
      keep=0
      for pattern in "$@"; do
        case "$name" in "$pattern" | "$pattern"_*) keep=1 ;; esac
      done
      [ $keep = 1 ] || continue
    fi
    proofs+=("$(basename "$file" .sby) $task")
  done
done

# ORDER
# Proofs start longest first by the times of the last run, so that a long one does not start last
# beside an idle job. A proof without a time starts first, in list order.
times=build/formal_times.tsv
order=$(for proof in "${proofs[@]}"; do
  name=${proof/ /_}
  seconds=$(awk -v name="$name" '$1 == name { print $2; exit }' "$times" 2>/dev/null)
  echo "${seconds:-100000} $proof"
done | sort -s -k1,1nr | cut -d' ' -f2-)

run_one() {
  local unit=$1 task=$2 build=$3 limit=$4
  local name=${unit}_${task} dir=$build/${unit}_${task}
  rm -rf "$dir"
  local start=$SECONDS
  (cd dv/formal && timeout "$limit" sby -f -d "../../$dir" "$unit.sby" "$task") >"$dir.log" 2>&1
  local status=$? seconds=$((SECONDS - start))
  if [ "$status" -eq 124 ]; then
    echo "RESULT $name timeout ${seconds}s"
  elif grep -q "DONE (PASS" "$dir.log"; then
    echo "RESULT $name pass ${seconds}s"
  else
    local status_word
    status_word=$(grep -o 'DONE ([A-Z]*' "$dir.log" | tail -n 1 | sed 's/DONE (//' | tr 'A-Z' 'a-z')
    echo "RESULT $name ${status_word:-error} ${seconds}s"
  fi
}
export -f run_one

results=$build/results
: >"$results"
if [ -n "$missing" ]; then
  for proof in "${proofs[@]}"; do
    echo "RESULT ${proof/ /_} missing-tool:$missing 0s" >>"$results"
  done
elif [ "${#proofs[@]}" -gt 0 ]; then
  printf '%s\n' "$order" |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" '"$build $limit" >"$results"
  # Times of proofs outside this run are kept for the next ordering.
  awk 'FILENAME == ARGV[1] { seen[$1] = 1; print; next } !($1 in seen)' \
    <(awk '{ sub(/s$/, "", $4); print $2, $4 }' "$results") <(cat "$times" 2>/dev/null) >"$times.new"
  mv "$times.new" "$times"
fi

passed=0
failed=0
while read -r _ name result seconds; do
  if [ "$result" = pass ]; then
    echo "PASS formal $name ($seconds)"
    passed=$((passed + 1))
  elif grep -q "^$name " "$known" 2>/dev/null; then
    echo "KNOWN formal $name: $result, $(grep "^$name " "$known" | cut -d' ' -f2-)"
  else
    echo "FAIL formal $name: $result after $seconds, see $build/$name.log"
    failed=$((failed + 1))
  fi
done < <(sort "$results")

[ "${#proofs[@]}" -gt 0 ] || { echo "FAIL formal: no proofs found"; failed=$((failed + 1)); }
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
