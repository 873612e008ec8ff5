export DESIGN_NAME     = sgt_central
export DESIGN_NICKNAME = sgt_central
export PLATFORM        = ihp-sg13g2

export SYN_DIR         := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PROJECT_DIR     := $(abspath $(SYN_DIR)/..)
export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*$$' $(PROJECT_DIR)/rtl/sgt_central.f))
export VERILOG_DEFINES = -DSGT_IHP_SRAM
# Macro port views, black-boxed by the flow in favour of their Liberty models
export VERILOG_FILES  += $(SYN_DIR)/sram_macros.v
export SDC_FILE        = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNERS            = slow fast
export HOLD_SLACK_MARGIN  = 0.2

export SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export SRAM_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist
export ADDITIONAL_LEFS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS        = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS   = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS       = $(ADDITIONAL_TYP_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# The capture queue, release log, pin queue and the Local build's outbound queue are small flop arrays
# of up to 4,864 bits.
export SYNTH_MEMORY_MAX_BITS = 8192

# Flat synthesis of the whole core spends most of an hour in ABC, so units are mapped one by one.
export SYNTH_HIERARCHICAL     = 1
export SYNTH_MINIMUM_KEEP_SIZE = 500

# The flow maps with ABC at the end of synthesis even with -noabc. Its speed script ran for most of
# an hour on this design, so the short area script is used.
export ABC_AREA = 1
