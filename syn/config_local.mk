# The Local build has eight sources and only the 512x64 macros. Everything else is shared with the
# Central build.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export DESIGN_NAME     = sgt_local
export DESIGN_NICKNAME = sgt_local
export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*$$' $(PROJECT_DIR)/rtl/sgt_local.f))
export VERILOG_FILES  += $(SYN_DIR)/sram_macros.v

export SRAM_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist
