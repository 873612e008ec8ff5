#!/usr/bin/env bash
# Lays out each unit of syn/pnr_units.txt (or the units named) through the OpenROAD flow to the
# final report and checks routing, router DRC and setup and hold slack at both corners.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
list=syn/pnr_units.txt
jobs=${PNR_JOBS:-2}
top=$PWD

# ONE UNIT
# --mapped stops after synthesis and times the netlist as make synth does, for the margin table of
# the layout notes.
if [ "${1:-}" = --one ] || [ "${1:-}" = --mapped ]; then
  mode=$1
  unit=$2
  read -r _ build floorplan density macros params _ < <(awk -v unit="$unit" '$1 == unit' "$list")
  [ -n "${build:-}" ] && [ "$build" != parts ] || { echo "FAIL pnr $unit: not a layout row of $list"; exit 1; }
  work=$top/build/pnr/$unit
  [ "$mode" = --mapped ] && work=$top/build/pnr_mapped/$unit
  mkdir -p "$work"
  case "$floorplan" in
    util:*) area=(CORE_UTILIZATION="${floorplan#util:}") ;;
    core:*)
      side=${floorplan#core:}
      area=(CORE_UTILIZATION= DIE_AREA="0 0 $((side + 40)) $((side + 40))"
        CORE_AREA="20 20 $((side + 20)) $((side + 20))") ;;
    *) echo "FAIL pnr $unit: floorplan '$floorplan' is neither util:N nor core:N"; exit 1 ;;
  esac
  top_params=()
  [ "${params:--}" != - ] && top_params=(VERILOG_TOP_PARAMS="$(echo "$params" | tr ',=' '  ')")
  settings=(DESIGN_CONFIG="$top/syn/config_pnr.mk" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}"
    PNR_UNIT="$unit" PNR_BUILD="$build" PNR_MACROS="$macros" PLACE_DENSITY="$density" "${area[@]}"
    "${top_params[@]}")

  # SYNTHESIS ONLY
  if [ "$mode" = --mapped ]; then
    nice -n 10 make -f "$FLOW_HOME/Makefile" "${settings[@]}" synth >"$work/flow.log" 2>&1 ||
      { echo "FAIL mapped $unit: flow stopped, see $work/flow.log"; exit 1; }
    odb=$work/results/ihp-sg13g2/$unit/base/1_synth.odb
    nice -n 10 bash syn/sta.sh "$odb" "$work/sta.log" >"$work/sta.out"
    # The margin verdict of syn/sta.sh is for the whole build, so only its figures are taken here.
    if grep -q "^FAIL sta" "$work/sta.out"; then
      grep "^FAIL sta" "$work/sta.out"
      exit 1
    fi
    figures=$(awk '/^cells / { cells = $2 } /^total slow setup / { slow = $5 }
      /^register slow setup / { register = $4 == "none" ? "none" : $5 } /^total fast setup / { fast = $5 }
      END { if (cells != "" && slow != "" && register != "" && fast != "")
        print "cells", cells, "setup slow", slow, "register", register, "fast", fast }' "$work/sta.log")
    [ -n "$figures" ] || { echo "FAIL mapped $unit: no slack figures in $work/sta.log"; exit 1; }
    echo "mapped $unit: $figures, see $work/sta.log"
    exit 0
  fi

  # LAYOUT
  final=$work/results/ihp-sg13g2/$unit/base/6_final.odb
  # The wall time is kept from the run that last wrote the final database.
  before=$(stat -c %Y "$final" 2>/dev/null || echo none)
  start=$(date +%s)
  nice -n 10 make -f "$FLOW_HOME/Makefile" "${settings[@]}" >"$work/flow.log" 2>&1
  status=$?
  [ "$(stat -c %Y "$final" 2>/dev/null || echo none)" != "$before" ] &&
    echo $(($(date +%s) - start)) >"$work/wall_seconds"
  reports=$work/reports/ihp-sg13g2/$unit/base
  check=$reports/6_pnr_check.rpt
  route=$work/logs/ihp-sg13g2/$unit/base/5_2_route.json
  if [ $status -ne 0 ]; then
    echo "FAIL pnr $unit: flow stopped, see $work/flow.log"
    exit 1
  fi
  [ -f "$check" ] || { echo "FAIL pnr $unit: no $check"; exit 1; }
  [ -f "$route" ] || { echo "FAIL pnr $unit: no $route"; exit 1; }
  exec python3 "$top/syn/pnr_check.py" "$unit" "$check" "$route" "$work/wall_seconds"
fi

# ALL UNITS
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(awk '!/^#/ && NF { print $1 }' "$list")
fi

# ROWS
declare -A build_of parts_of
while read -r unit build third _; do
  if [ -n "${build_of[$unit]:-}" ]; then
    echo "FAIL pnr $unit: listed twice in $list"
    exit 1
  fi
  if [ "$build" = parts ]; then
    [ -n "$third" ] || { echo "FAIL pnr $unit: parts row names no parts"; exit 1; }
    parts_of[$unit]=${third//,/ }
  elif [ -z "$build" ] || [ ! -f "rtl/sgt_$build.f" ]; then
    echo "FAIL pnr $unit: build '$build' is neither parts nor a file list rtl/sgt_<build>.f"
    exit 1
  fi
  build_of[$unit]=$build
done < <(awk '!/^#/ && NF' "$list")

# Every part must be a row of the list, and no row may be a part of itself.
check_parts() {
  local unit=$1 part
  shift
  for part in ${parts_of[$unit]:-}; do
    [ -n "${build_of[$part]:-}" ] || { echo "FAIL pnr $unit: part $part is not in $list"; exit 1; }
    case " $unit $* " in
      *" $part "*) echo "FAIL pnr $unit: part $part contains $unit"; exit 1 ;;
    esac
    check_parts "$part" "$unit" "$@"
  done
}

run=()
for unit in "${units[@]}"; do
  [ -n "${build_of[$unit]:-}" ] || { echo "FAIL pnr $unit: not in $list"; exit 1; }
  check_parts "$unit"
  [ "${build_of[$unit]}" = parts ] || run+=("$unit")
done

# LAYOUTS
mkdir -p build/pnr
summary=$(mktemp)
printf '%s\n' "${run[@]}" | xargs -r -P "$jobs" -I{} bash syn/pnr.sh --one {} | tee "$summary"
declare -A result_of
for unit in "${run[@]}"; do
  result_of[$unit]=fail
  grep -q "^PASS pnr $unit:" "$summary" && result_of[$unit]=pass
done
rm -f "$summary"

# PARTS
# A parts row fails when any part fails, and is not run while a part was not run.
row_result() {
  local part result=pass
  [ "${build_of[$1]}" = parts ] || { echo "${result_of[$1]:-none}"; return; }
  for part in ${parts_of[$1]}; do
    case $(row_result "$part") in
      fail) result=fail ;;
      none) [ $result = fail ] || result=none ;;
    esac
  done
  echo $result
}
passed=0
failed=0
skipped=0
for unit in "${units[@]}"; do
  result=$(row_result "$unit")
  if [ "${build_of[$unit]}" = parts ]; then
    reasons=()
    for part in ${parts_of[$unit]}; do
      [ "$(row_result "$part")" = "$result" ] && reasons+=("$part")
    done
    case $result in
      pass) echo "PASS pnr $unit: all parts pass" ;;
      fail) echo "FAIL pnr $unit: ${reasons[*]} failed" ;;
      none) echo "NOT RUN pnr $unit: ${reasons[*]} not run" ;;
    esac
  fi
  case $result in
    pass) passed=$((passed + 1)) ;;
    fail) failed=$((failed + 1)) ;;
    none) skipped=$((skipped + 1)) ;;
  esac
done
echo "pnr: $passed passed, $failed failed, $skipped not run"
[ $failed -eq 0 ] && [ $skipped -eq 0 ]
