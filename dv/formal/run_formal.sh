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

# TASKS
# Every .sby is read once into one line per task: file, task, mode and the PROVE_GROUPS list of its
# read command, tab separated. The list is 0 for a read without PROVE_GROUPS and empty without a read.
tasks=$(awk '
  function applies(prefix, task,   item, n, k) {
    n = split(prefix, item, " ")
    for (k = 1; k <= n; k++)
      if (item[k] == task || (item[k] ~ /^~/ && substr(item[k], 2) != task)) return 1
    return 0
  }
  function flush(   t) {
    for (t = 1; t <= count; t++) print unit "\t" task[t] "\t" mode[task[t]] "\t" groups[task[t]]
  }
  FNR == 1 {
    flush()
    unit = FILENAME; sub(/.*\//, "", unit); sub(/\.sby$/, "", unit)
    section = ""; count = 0; split("", mode); split("", groups)
  }
  /^\[/ { section = $0; next }
  section == "[tasks]" && NF && $1 !~ /^#/ { task[++count] = $1 }
  section == "[options]" || section == "[script]" {
    prefix = ""; line = $0
    if (line ~ /^[~A-Za-z0-9_ ]+:/) {
      prefix = line; sub(/:.*/, "", prefix); sub(/^[^:]*: */, "", line)
    }
    for (t = 1; t <= count; t++) {
      if (prefix != "" && !applies(prefix, task[t])) continue
      if (line ~ /^mode /) mode[task[t]] = substr(line, 6)
      if (line ~ /^read/) {
        list = line ~ /PROVE_GROUPS=/ ? line : "PROVE_GROUPS=0"
        sub(/.*PROVE_GROUPS=/, "", list); sub(/ .*/, "", list); groups[task[t]] = list
      }
    }
  }
  END { flush() }' dv/formal/*.sby) || { echo "FAIL formal: the .sby files could not be read"; exit 1; }

# One proof is one task, named <file>_<task>. Arguments keep only the proofs whose name equals one
# of them or starts with it and an underscore (merge_order, merge_order_fate).
proofs=()
while IFS=$'\t' read -r unit task _; do
  [ -n "$unit" ] || continue
  name=${unit}_$task
  if [ $# -gt 0 ]; then
    keep=0
    for pattern in "$@"; do
      case "$name" in "$pattern" | "$pattern"_*) keep=1 ;; esac
    done
    [ $keep = 1 ] || continue
  fi
  proofs+=("$unit $task")
done <<<"$tasks"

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

# GROUPS
# A wrapper that uses the INVARIANT macro must have every group it uses asserted in a proving task
# of its .sby (a task without PROVE_GROUPS asserts every group), or that group is only ever assumed.
# Group numbers of the form base + genvar take the loop's range.
units=$(printf '%s\n' "${proofs[@]}" | cut -d' ' -f1 | sort -u)
for props in dv/formal/*_props.sv; do
  grep -q '`INVARIANT(' "$props" || continue
  unit=$(basename "$props" _props.sv)
  [ $# -eq 0 ] || printf '%s\n' "$units" | grep -qx "$unit" || continue
  if [ ! -f "dv/formal/$unit.sby" ]; then
    echo "FAIL formal groups $props: dv/formal/$unit.sby not found"
    failed=$((failed + 1))
    continue
  fi
  report=$(TASKS="$tasks" awk -v props="$props" -v unit="$unit" -v sby="dv/formal/$unit.sby" '
    function fail(text) { print "FAIL formal groups " props ": " text; bad++ }
    /(localparam|parameter) .* = [0-9]+[;,]?$/ {
      line = $0; sub(/ *[;,]$/, "", line); n = split(line, word, " ")
      value[word[n - 2]] = word[n]
    }
    FILENAME == props && /for \(genvar [a-z_]+ = 0; / {
      line = $0; sub(/.*for \(genvar /, "", line); split(line, word, "[ ;]+")
      range[word[1]] = word[6] ~ /^[0-9]+$/ ? word[6] : value[word[6]]
    }
    FILENAME == props && /`INVARIANT\(/ {
      line = $0; sub(/.*`INVARIANT\( */, "", line); sub(/ *,.*/, "", line)
      if (line ~ /^[0-9]+$/) { used[line + 0] = 1; next }
      n = split(line, word, " ")
      if (n != 3 || word[1] !~ /^[0-9]+$/ || word[2] != "+" || range[word[3]] == "") {
        fail("group " line " not understood at line " FNR); next
      }
      for (k = 0; k < range[word[3]]; k++) used[word[1] + k] = 1
    }
    END {
      lines = split(ENVIRON["TASKS"], task, "\n")
      for (t = 1; t <= lines; t++) {
        split(task[t], field, "\t")
        if (field[1] != unit || field[3] != "prove") continue
        proving++
        n = split(field[4], word, ",")
        for (k = 1; k <= n; k++) asserted[word[k] + 0] = 1
      }
      if (!proving) fail("no proving task in " sby)
      total = 0
      for (group in used) {
        total++
        if (!(0 in asserted) && !(group in asserted))
          fail("group " group " is asserted in no task of " sby)
      }
      for (group in asserted)
        if (group != 0 && !(group in used)) fail("group " group " is listed in " sby " but not used")
      if (!total) fail("no groups found")
      if (bad) exit 1
      print "PASS formal groups " props " (" total " groups in " proving " proving tasks)"
    }' rtl/sgt_pkg.sv "$props" 2>&1)
  status=$?
  sort -V <<<"$report"
  passed=$((passed + $(grep -c '^PASS' <<<"$report")))
  failed=$((failed + $(grep -c '^FAIL' <<<"$report")))
  if [ "$status" -ne 0 ] && ! grep -q '^FAIL' <<<"$report"; then
    echo "FAIL formal groups $props: check stopped with status $status"
    failed=$((failed + 1))
  fi
done

[ "${#proofs[@]}" -gt 0 ] || { echo "FAIL formal: no proofs found"; failed=$((failed + 1)); }
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
