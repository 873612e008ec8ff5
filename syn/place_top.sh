#!/usr/bin/env bash
# Places one build (central by default, or local) with the stock flow up to detailed placement, with
# every SRAM macro and the macro power grid, and times it with placement parasitics at both corners.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build=${1:-central}
case "$build" in
  central) config=$PWD/syn/config.mk design=sgt_central work=$PWD/build/orfs ;;
  local) config=$PWD/syn/config_local.mk design=sgt_local work=$PWD/build/orfs_local ;;
  *) echo "FAIL place_top: unknown build '$build' (central or local)"; exit 1 ;;
esac
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL place_top: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
mkdir -p "$work"

# FLOW
# The synthesis is that of make synth in the same folder. Timing- and routability-driven global
# placement are off, because each adds hours on a million cells, and the flow's own metric
# reports, which time the design again after every step, are left to the timing below.
settings=(DESIGN_CONFIG="$config" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-8}"
  CORE_MARGIN=20 PDN_TCL="$PWD/syn/pnr_pdn.tcl" MACRO_PLACE_HALO="20 20"
  GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 SKIP_REPORT_METRICS=1
  PRE_FLOORPLAN_TCL="$PWD/syn/place_floorplan.tcl")
make -f "$FLOW_HOME/Makefile" "${settings[@]}" place >"$work/place.log" 2>&1
status=$?
results=$work/results/ihp-sg13g2/$design/base
odb=$results/3_place.odb

# SETUP REPAIR
# PLACE_REPAIR=1 runs the flow's setup repair on the placed build and times its result instead.
if [ $status -eq 0 ] && [ "${PLACE_REPAIR:-0}" = 1 ]; then
  odb=$results/3_6_place_repair_setup.odb
  [ "$odb" -nt "$results/3_place.odb" ] ||
    /usr/bin/time -f "Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB." \
      make -f "$FLOW_HOME/Makefile" "${settings[@]}" RUN_SCRIPT="$PWD/syn/place_repair.tcl" \
      RUN_LOG_NAME_STEM=3_6_place_repair_setup run >"$work/place_repair.log" 2>&1
  status=$?
  grep "^Elapsed time:" "$work/place_repair.log" >>"$work/logs/ihp-sg13g2/$design/base/3_6_place_repair_setup.log"
fi

# STAGES
# Wall time and peak memory of each flow step, from the step logs in the order they were written
logs=$work/logs/ihp-sg13g2/$design/base
for log in $(ls -tr "$logs"/*.log 2>/dev/null); do
  line=$(grep -h "^Elapsed time:" "$log" | tail -n 1)
  [ -n "$line" ] || continue
  echo "$line" | awk -v step="$(basename "$log" .log)" '{
    elapsed = $3; sub(/\[.*/, "", elapsed); n = split(elapsed, t, ":")
    seconds = (n == 3) ? t[1] * 3600 + t[2] * 60 + t[3] : t[1] * 60 + t[2]
    memory = $NF; sub(/KB\.$/, "", memory)
    printf "stage %-24s %7d s  peak %7d MB\n", step, seconds, memory / 1024 }'
done
if [ $status -ne 0 ]; then
  echo "FAIL place_top: flow stopped, see $work/place.log and $work/place_repair.log"
  tail -n 20 "$work/place.log"
  exit 1
fi
[ -f "$odb" ] || { echo "FAIL place_top: no $odb"; exit 1; }
log=$work/place_sta.log
[ "${PLACE_REPAIR:-0}" = 1 ] && log=$work/place_sta_repair.log
PARASITICS=placement bash syn/sta.sh "$odb" "$log"
