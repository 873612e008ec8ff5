# PNR_UNIT, PNR_BUILD and the floorplan variables come from syn/pnr.sh, one unit of syn/pnr_units.txt
# at a time. Everything else is shared with the build synthesis.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*$$' $(PROJECT_DIR)/rtl/sgt_$(PNR_BUILD).f))
export VERILOG_FILES  += $(SYN_DIR)/sram_macros.v

# A unit is small enough to map flat.
export SYNTH_HIERARCHICAL = 0

# The IHP power ring needs 20 um between die and core.
export CORE_MARGIN = 20

# Hold buffer limit and macro hold reserve of repair_timing
export PRE_CTS_TCL           = $(SYN_DIR)/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/pnr_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_hold_end.tcl

# Per-corner setup and hold, routing and router DRC summary for syn/pnr.sh
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_report.tcl

# Units with SRAM macros: Metal5 stripes join the macro pins on Metal4 to the core grid.
ifeq ($(PNR_MACROS),1)
export PDN_TCL          = $(SYN_DIR)/pnr_pdn.tcl
export MACRO_PLACE_HALO = 20 20
endif

# Macro channels of sgt_record_buffer. The ports keep to the channel ends on the left and right
# edges, since the macros and their halos fill the rest of every edge.
ifeq ($(PNR_UNIT),sgt_record_buffer)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr_record_buffer.tcl
# The port paths into the macro addresses lost 0.8 ns of setup slack from the global route estimate
# to detailed routing, so repair keeps 1 ns of setup slack in reserve.
# The constraints and the pass criteria are unchanged.
export SETUP_SLACK_MARGIN  = 1.0
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:* \
  -exclude left:0-372 -exclude left:524-1219 -exclude left:1370-1740 \
  -exclude right:0-372 -exclude right:524-1219 -exclude right:1370-1740
endif

# Macro placement of sgt_skew_fifo. The ports keep off the edge spans behind the macros and their
# halos, since nets from there crossed the macros in global routing.
ifeq ($(PNR_UNIT),sgt_skew_fifo)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr_skew_fifo.tcl
export PLACE_PINS_ARGS     = -exclude left:0-255 -exclude left:1091-1345 \
  -exclude bottom:0-846 -exclude top:0-846
endif

# Scheduler. Hold buffers on its port paths left negative setup slack after the global route, so
# repair keeps 1 ns of setup slack in reserve, as in the record buffer. The constraints and the pass
# criteria are unchanged. Its macros are fixed where the macro placer put them, and the ports keep
# off the edge spans behind them, since its second layout overflowed in global routing with ports
# there, as the first source FIFO layout did.
ifeq ($(PNR_UNIT),sgt_sched)
export SETUP_SLACK_MARGIN  = 1.0
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr_sched.tcl
export PLACE_PINS_ARGS     = -exclude left:0-400 -exclude left:1248-1647 \
  -exclude bottom:0-846 -exclude top:0-846
endif

# Merge at one source. Its port path from the FIFO head into the window's entries met setup after
# the clock tree and lost 0.14 ns of slack to global and detailed routing, so repair keeps 0.5 ns of
# setup slack in reserve. The constraints and the pass criteria are unchanged.
ifeq ($(PNR_UNIT),sgt_merge)
export SETUP_SLACK_MARGIN  = 0.5
endif

# Merge window. Its pop path left no setup slack after global routing in its first layout of this
# RTL, so repair keeps 0.3 ns of setup slack in reserve. The constraints and the pass criteria are
# unchanged.
ifeq ($(PNR_UNIT),sgt_merge_window)
export SETUP_SLACK_MARGIN  = 0.3
endif

# Control at two sources. Hold repair puts delay cells on the spill input paths into the shadow
# registers, which left no setup slack after global routing, so repair keeps 0.3 ns of setup slack
# in reserve. The constraints and the pass criteria are unchanged.
ifeq ($(PNR_UNIT),sgt_ctrl)
export SETUP_SLACK_MARGIN  = 0.3
endif
