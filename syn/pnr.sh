#!/usr/bin/env bash
# Lays out each unit of syn/pnr_units.txt (or the units named) through the OpenROAD flow to the
# final report and checks routing, router DRC and setup and hold slack at both corners.
set -u
origin=$PWD
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
list=syn/pnr_units.txt
jobs=${PNR_JOBS:-2}
top=$PWD

# ROW HASH
# Paths are taken relative to the tree and to the PDK, so that two clones of one commit give one
# hash. slang runs with the defines and compatibility mode of the flow's frontend and lists the
# files it elaborates.
synthesis_variables=(DESIGN_NAME VERILOG_DEFINES SYNTH_HDL_FRONTEND SYNTH_ARGS SYNTH_MEMORY_MAX_BITS
  SYNTH_HIERARCHICAL SYNTH_MINIMUM_KEEP_SIZE ABC_AREA ADDITIONAL_LIBS)
row_hash() (
  set -o pipefail
  unit=$1
  cd "$2" || exit 1
  tree=$PWD
  row=$(awk -v unit="$unit" '$1 == unit { print $2, $3, $4, $5, ($6 == "" ? "-" : $6) }' "$list")
  read -r build _ _ macros params <<<"$row"
  [ -n "${build:-}" ] && [ "$build" != parts ] || exit 1
  config=$(make -s -f syn/config_pnr.mk PNR_UNIT="$unit" PNR_BUILD="$build" PNR_MACROS="$macros" \
    --eval "hash_settings: ; \$(foreach name,${synthesis_variables[*]} VERILOG_FILES,\$(info \$(name)=\$(\$(name))))@:" \
    hash_settings) || exit 1
  config=${config//"$tree/"/}
  [ -n "${PDK_ROOT:-}" ] && config=${config//"$PDK_ROOT"/PDK_ROOT}
  read -ra defines <<<"$(sed -n 's/^VERILOG_DEFINES=//p' <<<"$config")"
  read -ra files <<<"$(sed -n 's/^VERILOG_FILES=//p' <<<"$config")"
  top_params=()
  [ "$params" != - ] && for param in ${params//,/ }; do top_params+=(-G "$param"); done
  deps=$(mktemp)
  trap 'rm -f "$deps"' EXIT
  slang --top "$unit" "${top_params[@]}" -D SYNTHESIS --compat=vcs "${defines[@]}" "${files[@]}" \
    --Mall "$deps" --depfile-trim -q >&2 || exit 1
  mapfile -t sources < <(sed "s|^$tree/||" "$deps" | sort -u)
  { echo "$row"; grep -v '^VERILOG_FILES=' <<<"$config"; sha256sum syn/constraint.sdc "${sources[@]}"; } |
    sha256sum | cut -c1-12
)

# HASH OF ONE ROW
if [ "${1:-}" = --hash ]; then
  tree=$(cd "$origin" && cd "${3:-$top}" && pwd) || exit 1
  hash=$(row_hash "${2:-}" "$tree") || { echo "no hash of ${2:-} in $tree" >&2; exit 1; }
  echo "hash $2 $hash"
  exit 0
fi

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
  if [ "$mode" = --one ]; then
    hash=$(row_hash "$unit" "$top") ||
      { rm -f "$work/result"; echo "FAIL pnr $unit: no hash, since the unit does not elaborate"; exit 1; }
    # The flow decides what to run again by file dates alone, so a change of settings, parameters or
    # configuration would reuse its stages. Stages left by a layout of another hash are removed.
    [ "$(cut -d ' ' -f 2 "$work/result" 2>/dev/null)" = "$hash" ] ||
      rm -rf "$work/objects" "$work/logs" "$work/reports" "$work/results"
    rm -f "$work/result"
  fi

  # A layout verdict gives the row's hash, and the row's result file keeps both.
  verdict() {
    echo "$2${hash:+, hash $hash}"
    [ "$mode" = --one ] && echo "$1 $hash" >"$work/result"
    [ "$1" = PASS ]
    exit
  }

  case "$floorplan" in
    util:*) area=(CORE_UTILIZATION="${floorplan#util:}") ;;
    core:*)
      side=${floorplan#core:}
      area=(CORE_UTILIZATION= DIE_AREA="0 0 $((side + 40)) $((side + 40))"
        CORE_AREA="20 20 $((side + 20)) $((side + 20))") ;;
    *) verdict FAIL "FAIL pnr $unit: floorplan '$floorplan' is neither util:N nor core:N" ;;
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
  [ $status -eq 0 ] || verdict FAIL "FAIL pnr $unit: flow stopped, see $work/flow.log"
  [ -f "$check" ] || verdict FAIL "FAIL pnr $unit: no $check"
  [ -f "$route" ] || verdict FAIL "FAIL pnr $unit: no $route"
  line=$(python3 "$top/syn/pnr_check.py" "$unit" "$check" "$route" "$work/wall_seconds") &&
    verdict PASS "$line"
  verdict FAIL "${line:-FAIL pnr $unit: no verdict from syn/pnr_check.py}"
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
declare -A build_of parts_of params_of
rows=()
while read -r unit build third _ _ sixth _; do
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
  [ "$build" = parts ] || params_of[$unit]=${sixth:--}
  build_of[$unit]=$build
  rows+=("$unit")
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

declare -A named
for unit in "${units[@]}"; do
  [ -n "${build_of[$unit]:-}" ] || { echo "FAIL pnr $unit: not in $list"; exit 1; }
  check_parts "$unit"
  named[$unit]=1
done

# HASHES AND KEPT RESULTS
# A result counts only at the hash it was laid out at. Without named rows, a row that passed at its
# present hash is not laid out again. Parts that are not named keep their results.
declare -A wanted hash_of result_of
rows_below() {
  local part
  wanted[$1]=1
  for part in ${parts_of[$1]:-}; do rows_below "$part"; done
}
for unit in "${units[@]}"; do rows_below "$unit"; done
stored_result() {
  case $(cat "build/pnr/$1/result" 2>/dev/null) in
    "PASS ${hash_of[$1]}") echo pass ;;
    "FAIL ${hash_of[$1]}") echo fail ;;
    *) echo none ;;
  esac
}
run=()
for unit in "${rows[@]}"; do
  [ -n "${wanted[$unit]:-}" ] && [ "${build_of[$unit]}" != parts ] || continue
  if ! hash_of[$unit]=$(row_hash "$unit" "$top"); then
    result_of[$unit]=fail
    echo "FAIL pnr $unit: no hash, since the unit does not elaborate"
  elif [ -z "${named[$unit]:-}" ]; then
    result_of[$unit]=$(stored_result "$unit")
  elif [ $# -eq 0 ] && [ "$(stored_result "$unit")" = pass ]; then
    result_of[$unit]=pass
    echo "PASS pnr $unit: kept from an earlier run of hash ${hash_of[$unit]}"
  else
    run+=("$unit")
  fi
done

# LAYOUTS
mkdir -p build/pnr
printf '%s\n' "${run[@]}" | xargs -r -P "$jobs" -I{} bash syn/pnr.sh --one {}
for unit in "${run[@]}"; do
  result_of[$unit]=$(stored_result "$unit")
  [ "${result_of[$unit]}" = none ] || continue
  if [ -f "build/pnr/$unit/result" ]; then
    echo "NOT RUN pnr $unit: its result is of another hash than ${hash_of[$unit]}"
  else
    result_of[$unit]=fail
    echo "FAIL pnr $unit: the layout left no result, hash ${hash_of[$unit]}"
  fi
done

# PARTS
# A parts row fails when any part fails, and is not run while a part was not run at its present
# hash.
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
# Parts laid out with top parameters, which stand for their modules at reduced sizes
reduced_parts() {
  local part
  for part in ${parts_of[$1]}; do
    if [ "${build_of[$part]}" = parts ]; then
      reduced_parts "$part"
    elif [ "${params_of[$part]}" != - ]; then
      echo "$part at ${params_of[$part]}"
    fi
  done
}
passed=0
failed=0
skipped=0
for unit in "${units[@]}"; do
  result=$(row_result "$unit")
  if [ "${build_of[$unit]}" = parts ]; then
    reduced=$(reduced_parts "$unit" | paste -sd ';' | sed 's/;/, /g')
    note=${reduced:+, on parts reduced from their module defaults: $reduced}
    reasons=()
    for part in ${parts_of[$unit]}; do
      [ "$(row_result "$part")" = "$result" ] && reasons+=("$part${hash_of[$part]:+ at ${hash_of[$part]}}")
    done
    case $result in
      pass) echo "PASS pnr $unit: all parts pass at their present hashes$note" ;;
      fail) echo "FAIL pnr $unit: ${reasons[*]} failed$note" ;;
      none) echo "NOT RUN pnr $unit: ${reasons[*]} not run$note" ;;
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
