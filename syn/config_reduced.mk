# The Central build at two sources for the gate-level test of syn/gate_top.sh, with the settings of
# the build synthesis.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export DESIGN_NAME     = sgt_central_reduced
export DESIGN_NICKNAME = sgt_central_reduced
export VERILOG_FILES  += $(SYN_DIR)/sgt_central_reduced.sv
