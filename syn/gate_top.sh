#!/usr/bin/env bash
# Synthesizes the Central build at two sources with the build settings, replays the top bench's short
# latency test on the netlist in Icarus against the model's strobes, and runs the reset check on it.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
top=sgt_central
nickname=sgt_central_reduced
test=gate_latency_192
seed=${SEED:-1}
work=$PWD/build/gate_top
netlist=$work/orfs/results/ihp-sg13g2/$nickname/base/1_2_yosys.v
stat=$work/orfs/reports/ihp-sg13g2/$nickname/base/synth_stat.txt
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
mkdir -p "$work"
start=$(date +%s)
stamp() {
  echo "gate_top: $1 done after $(($(date +%s) - start)) s"
}

# SYNTHESIS
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL gate_top: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
nice -n 5 make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config_reduced.mk" WORK_HOME="$work/orfs" \
  NUM_CORES="${NUM_CORES:-2}" synth >"$work/synth.log" 2>&1 || {
  echo "FAIL gate_top: synthesis stopped, see $work/synth.log"
  tail -n 20 "$work/synth.log"
  exit 1
}
[ -f "$netlist" ] || { echo "FAIL gate_top: no netlist $netlist"; exit 1; }
awk -v top=$top '/=== design hierarchy ===/ { found = 1 } found && $3 == top { print "cells " $1; exit }' "$stat"
grep "Chip area for top module" "$stat"
stamp synthesis

# STIMULUS AND MODEL STROBES
make -s bench BENCH=top JOBS="${JOBS:-2}" COVERAGE=0 >"$work/bench.log" 2>&1 ||
  { echo "FAIL gate_top: top bench did not build, see $work/bench.log"; exit 1; }
build/tb_top/Vtb +test=$test +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +gate_files="$work/$test" >"$work/rtl.log" 2>&1
grep -q "^PASS $test" "$work/rtl.log" ||
  { echo "FAIL gate_top: $test seed=$seed fails on the RTL, see $work/rtl.log"; tail -n 5 "$work/rtl.log"; exit 1; }
grep -E "^(run 0|FIGURE|PASS)" "$work/rtl.log"
stamp "RTL run and trace"

# REPLAY ON THE NETLIST
# The SRAM models are read in their functional view, since Icarus leaves out the timing checks that
# drive the delayed inputs of the other view.
models=()
for macro in $(grep -o 'RM_IHPSG13_1P_[0-9]*x[0-9]*_c2_bm_bist' "$netlist" | sort -u); do
  models+=("$sram/$macro.v")
done
[ ${#models[@]} -gt 0 ] && models+=("$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v")
iverilog -g2012 -gno-specify -DFUNCTIONAL -s sgt_gate_top_bench -o "$work/sim" syn/gate_top_bench.sv "$netlist" \
  "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" "${models[@]}" >"$work/compile.log" 2>&1 ||
  { echo "FAIL gate_top: iverilog stopped, see $work/compile.log"; grep -v ifnone "$work/compile.log" | head; exit 1; }
timeout 7200 vvp -n "$work/sim" +gate_files="$work/$test" >"$work/sim.log" 2>&1
status=$?
grep -E "^(PASS|FAIL)" "$work/sim.log" | head -n 20
stamp "netlist replay"
replay=fail
grep -q "^PASS gate_top" "$work/sim.log" && ! grep -q "^FAIL" "$work/sim.log" && [ $status -eq 0 ] && replay=pass
[ $replay = pass ] || grep -q "^FAIL" "$work/sim.log" ||
  echo "FAIL gate_top: no verdict (vvp status $status), see $work/sim.log"

# RESET CHECK
bash syn/gate_sim.sh $top "$netlist" $nickname
reset=$?
stamp "reset check"
[ $replay = pass ] && [ $reset -eq 0 ]
