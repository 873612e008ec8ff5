#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."

# The proof compares the merge and control block of the retiming change with those of its parent.
# Both are taken from git, so that later changes of the RTL do not enter it.
base=816658b1df3f7453abf304926631c33ed7b16842
change=ed3eb16
build=build/boundary_equiv
rm -rf "$build"
mkdir -p "$build/rtl"

for unit in sgt_merge sgt_ctrl; do
  if ! git show "$base:rtl/$unit.sv" >"$build/${unit}_old.sv"; then
    echo "FAIL boundary_equiv: $unit.sv not found at $base"
    exit 1
  fi
done
for unit in sgt_pkg sgt_ctrl_pkg sgt_ctrl_decision sgt_ctrl_rt sgt_ctrl sgt_merge_window sgt_merge_pins \
  sgt_merge; do
  if ! git show "$change:rtl/$unit.sv" >"$build/rtl/$unit.sv"; then
    echo "FAIL boundary_equiv: $unit.sv not found at $change"
    exit 1
  fi
done
cp dv/formal/equiv/merge_boundary.sby dv/formal/equiv/ctrl_boundary.sby "$build/"
cp dv/formal/equiv/ctrl_boundary_model.sv dv/formal/equiv/merge_boundary_env.sv \
  dv/formal/equiv/ctrl_boundary_props.sv "$build/"

# MUTANT
reload='s/boundary_ref_after_q <= ref_take ? next_queue_after : next_ref_after;'
reload+='/boundary_ref_after_q <= next_ref_after;/'
sed "$reload" "$build/rtl/sgt_merge.sv" >"$build/sgt_merge_ref_take.sv"
if cmp -s "$build/rtl/sgt_merge.sv" "$build/sgt_merge_ref_take.sv"; then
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
