`verilator_config
// Package constants are shared by both builds and by later units, so some are unused in one build.
lint_off -rule UNUSEDPARAM -file "*rtl/sgt_pkg.sv"
// APB protection attributes are ignored by the register port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_central.sv" -match "*'pprot_i'*"
// The throttle and the special trigger generator are not in this build yet, so these
// inputs are unused until they land.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_central.sv" -match "*'choke_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_central.sv" -match "*'error_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_central.sv" -match "*'eb_release_i'*"
// The throttle and the special trigger generator consume these settings and commands once they are built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_choke_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_error_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_autochoke_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_lock_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_emu_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_periodic_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_random_threshold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_calib_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_spill_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_scaler_period'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_lock_release'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_calibrate'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_scaler'*"
