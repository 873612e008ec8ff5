#!/usr/bin/env bash
# Simulates a synthesized netlist in Icarus from X through reset with the IHP cell models and checks
# that every control output is known on each cycle after reset.
set -u
cd "$(dirname "$0")/.."
top=${1:?usage: syn/gate_sim.sh <top module> [netlist] [work name]}
netlist=${2:-build/pnr/$top/results/ihp-sg13g2/$top/base/1_2_yosys.v}
work=build/gate_sim/${3:-$top}
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
[ -f "$netlist" ] || { echo "FAIL gate_sim $top: no netlist $netlist"; exit 1; }
mkdir -p "$work"
python3 syn/gate_sim_tb.py "$netlist" "$top" "$work/bench.v" ||
  { echo "FAIL gate_sim $top: no bench written"; exit 1; }

# SRAM models for the macros the netlist uses
models=()
for macro in $(grep -o 'RM_IHPSG13_1P_[0-9]*x[0-9]*_c2_bm_bist' "$netlist" | sort -u); do
  models+=("$sram/$macro.v")
done
[ ${#models[@]} -gt 0 ] && models+=("$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v")

# The cell models carry specify paths that Icarus does not support; they are not used here.
iverilog -g2012 -gno-specify -s sgt_gate_bench -o "$work/sim" "$work/bench.v" "$netlist" \
  "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" "${models[@]}" >"$work/compile.log" 2>&1 ||
  { echo "FAIL gate_sim $top: iverilog stopped, see $work/compile.log"; grep -v ifnone "$work/compile.log" | head; exit 1; }
timeout 1800 vvp -n "$work/sim" >"$work/sim.log" 2>&1
status=$?
grep -E "^(PASS|FAIL)" "$work/sim.log"
grep -q "^PASS gate_sim" "$work/sim.log" && ! grep -q "^FAIL" "$work/sim.log" && [ $status -eq 0 ] && exit 0
grep -q "^FAIL" "$work/sim.log" || echo "FAIL gate_sim $top: no verdict (vvp status $status), see $work/sim.log"
exit 1
