`verilator_config
// Package constants are shared by both builds and by later units, so some are unused in one build.
lint_off -rule UNUSEDPARAM -file "*rtl/sgt_pkg.sv"
// APB protection attributes are ignored by the register port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_central.sv" -match "*'pprot_i'*"
// Each top leaves open the core outputs of the other build, which the core drives low in it.
lint_off -rule PINCONNECTEMPTY -file "*rtl/sgt_central.sv" -match "*'tx_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sgt_local.sv" -match "*'m_axis_t*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sgt_local.sv" -match "*'strobe_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sgt_local.sv" -match "*'lane_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sgt_local.sv" -match "*'calib_pulse_o'*"
// TX_SOURCE_ID names the outbound link, which only the Local build has.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_tx_source_id'*"
// The next value of now loads the scheduler's copy, which only the Central build has.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'now_next'*"
// The register port keeps REF_SOURCE below the number of sources, so with eight sources the top bit
// of the four-bit index is zero.
lint_off -rule WIDTHTRUNC -file "*rtl/sgt_merge.sv" -match "*requires 3 bit index, not 4 bits*"
// APB protection attributes are ignored by the register port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_local.sv" -match "*'pprot_i'*"
// The Local build has no scheduler, record builder or distribution, so their settings, the record
// read port of the source FIFOs and the record fields of a candidate are unused in it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'m_axis_tready_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_latency'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_spacing'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_high_mark'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_low_mark'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'fifo_record_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cond_sched_cand'*"
// The Local build has no throttle, so the detector inputs of the core and the throttle settings are unused
// in it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'choke_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'error_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'eb_release_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_choke_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_error_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_autochoke_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_lock_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_emu_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_lock_release'*"
// The Local build sends candidates on its outbound link, which carries no statistics epoch.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cond_sched_cand_epoch'*"
// The Local build has no scheduler, throttle or special trigger generator, so the signals between them
// are unused there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'special_sched_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'sched_special_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'throttle_special_*'*"
// The Local build keeps only the spill state of the special trigger generator, so the stream and
// calibration settings, their commands and the generator's package constants are unused in it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_periodic_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_random_threshold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_calib_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'cfg_scaler_period'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_calibrate'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_core.sv" -match "*'ctrl_scaler'*"
lint_off -rule UNUSEDPARAM -file "*rtl/sgt_special_pkg.sv"
// The Local build has no special triggers, so the statistics unit keeps no counters for their events.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sgt_stats.sv" -match "*'special_event'*"
