# The Central build at two sources for the gate-level test of syn/gate_top.sh, with the settings of
# the build synthesis.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

# The netlist keeps the module name sgt_central, so the nickname keeps its results apart from the
# full build's.
export DESIGN_NICKNAME    = sgt_central_reduced
export VERILOG_TOP_PARAMS = NUM_SOURCES 2
