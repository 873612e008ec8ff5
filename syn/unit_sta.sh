#!/usr/bin/env bash
# Maps one unit alone as the flow does (fast adders, ABC area script, slow Liberty) and times it
# after buffering with an ideal clock and 2 ns port delays, to compare a unit before and after a change.
# The buffers that ABC inserts are removed first, as the flow does at global placement, so that
# its chains of small buffers on wide fanouts do not stand in for the repair.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
unit=${1:?usage: syn/unit_sta.sh <module> [paths]}
paths=${2:-5}
[[ $unit =~ ^[A-Za-z_][A-Za-z0-9_]*$ ]] || { echo "FAIL unit_sta: '$unit' is not a module name"; exit 1; }
lib=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# WORK FOLDER
# UNIT_PARAMS=NAME=VALUE,... sets parameters of the unit. Every parameter set and file list gets a
# folder of its own, and the folder is emptied first so that a run that stops leaves no figures of
# an earlier one behind.
settings=$(tr -s ', \t' '\n' <<<"${UNIT_PARAMS:-}" | sed '/^$/d')
params=""
while read -r setting; do
  [ -n "$setting" ] || continue
  [[ $setting =~ ^[A-Za-z_][A-Za-z0-9_]*=[A-Za-z0-9_.+-]+$ ]] ||
    { echo "FAIL unit_sta: parameter '$setting' is not NAME=VALUE"; exit 1; }
  params+="-G $setting "
done <<<"$settings"
work=build/unit_sta/$unit
[ -z "$settings" ] || work=$work-$(paste -sd, <<<"$settings")
[ -z "${FILELIST:-}" ] || work=$work-$(basename "$FILELIST" .f)
rm -rf "$work"
mkdir -p "$work"
printf 'set_driving_cell sg13g2_buf_4\nset_load 6.0\n' >"$work/abc.constr"
yosys -q -l "$work/synth.log" -p "
    read_verilog -lib syn/sram_macros.v
    read_slang -DSGT_IHP_SRAM $params --top $unit -f ${FILELIST:-rtl/sgt_central.f}
    synth -top $unit -flatten -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v
    techmap -map $FLOW_HOME/platforms/ihp-sg13g2/cells_latch.v
    dfflibmap -liberty $lib -dont_use sg13g2_dfrbp_2
    opt
    setundef -zero
    abc -script $FLOW_HOME/scripts/abc_area.script -liberty $lib -constr $work/abc.constr -D 10417
    splitnets
    opt_clean -purge
    hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
    stat -liberty $lib
    write_verilog -noattr $work/netlist.v
  " >/dev/null 2>&1 || { echo "FAIL unit_sta: yosys stopped, see $work/synth.log"; exit 1; }
cat >"$work/sta.tcl" <<TCL
read_lef $FLOW_HOME/platforms/ihp-sg13g2/lef/sg13g2_tech.lef
read_lef $FLOW_HOME/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef
foreach macro {512x64 1024x64} {
  read_lef $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_\${macro}_c2_bm_bist.lef
  read_liberty $sram/RM_IHPSG13_1P_\${macro}_c2_bm_bist_slow_1p08V_125C.lib
}
read_liberty $lib
read_verilog $work/netlist.v
link_design $unit
create_clock -name core_clock -period 10.417 [get_ports clk_i]
set_clock_uncertainty 0.2 [get_clocks core_clock]
set_input_delay -max 2.0 -clock core_clock [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay -max 2.0 -clock core_clock [all_outputs]
set_false_path -from [get_ports rst_ni]
set_max_fanout 24 [current_design]
remove_buffers
repair_design -pre_placement
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 -format end
report_checks -path_delay max -format full -fields {fanout} -digits 3
report_worst_slack -max -digits 3
report_wns -digits 3
report_tns -digits 3
TCL
openroad -no_init -exit "$work/sta.tcl" >"$work/sta.log" 2>&1 ||
  { echo "FAIL unit_sta: openroad stopped, see $work/sta.log"; exit 1; }
grep -E "Chip area|cells$" "$work/synth.log" | tail -n 2
grep -E "^(worst slack|wns|tns)" "$work/sta.log" || { echo "FAIL unit_sta: no timing summary, see $work/sta.log"; exit 1; }
