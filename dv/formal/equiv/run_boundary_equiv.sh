#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."

# The previous merge and control block are taken from the parent of the retiming change.
base=816658b1df3f7453abf304926631c33ed7b16842
build=build/boundary_equiv
mkdir -p "$build"

for unit in sgt_merge sgt_ctrl; do
  if ! git show "$base:rtl/$unit.sv" >"$build/${unit}_old.sv"; then
    echo "FAIL boundary_equiv: $unit.sv not found at $base"
    exit 1
  fi
done
cp dv/formal/equiv/merge_boundary.sby dv/formal/equiv/ctrl_boundary.sby "$build/"
cp dv/formal/equiv/merge_boundary_old.sv dv/formal/equiv/merge_boundary_new.sv \
  dv/formal/equiv/ctrl_boundary_props.sv "$build/"

# MUTANT
reload='s/boundary_ref_after_q <= ref_take ? next_queue_after : next_ref_after;'
reload+='/boundary_ref_after_q <= next_ref_after;/'
sed "$reload" rtl/sgt_merge.sv >"$build/sgt_merge_ref_take.sv"
if cmp -s rtl/sgt_merge.sv "$build/sgt_merge_ref_take.sv"; then
  echo "FAIL boundary_equiv: the ref_take mutant left the merge unchanged"
  exit 1
fi

# PROOFS
cd "$build"
status=0
tasks=("ctrl_boundary new" "ctrl_boundary old" "ctrl_boundary swapped" "ctrl_boundary cover"
  "merge_boundary late_time" "merge_boundary ref_take" "merge_boundary sources1"
  "merge_boundary sources2")
for entry in "${tasks[@]}"; do
  read -r unit task <<<"$entry"
  start=$(date +%s)
  nice -n 10 timeout "${BOUNDARY_TIMEOUT:-900}" sby -f "$unit.sby" "$task" >"${unit}_$task.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "DONE (.*, rc=0)" "${unit}_$task.log"; then
    echo "PASS ${unit}_$task ${seconds}s"
  else
    echo "FAIL ${unit}_$task ${seconds}s (rc $rc, see $build/${unit}_$task.log)"
    status=1
  fi
done
exit $status
