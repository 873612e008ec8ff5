#!/usr/bin/env bash
# Synthesizes one build (central by default, or local) with the IHP macros in the OpenROAD flow and
# times the netlist as mapped at the slow and fast corners.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
build=${1:-central}
case "$build" in
  central) config=$PWD/syn/config.mk ;;
  local) config=$PWD/syn/config_local.mk ;;
  *) echo "FAIL synth: unknown build '$build' (central or local)"; exit 1 ;;
esac
work=$PWD/build/orfs_$build
[ "$build" = central ] && work=$PWD/build/orfs
mkdir -p "$work"
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL synth: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" synth >"$work/synth.log" 2>&1 || {
  echo "FAIL synth: flow stopped, see $work/synth.log"
  tail -n 20 "$work/synth.log"
  exit 1
}
odb=$(find "$work/results" -name 1_synth.odb | head -n 1)
[ -n "$odb" ] || { echo "FAIL synth: no 1_synth.odb"; exit 1; }
bash syn/sta.sh "$odb" "$work/sta.log"
