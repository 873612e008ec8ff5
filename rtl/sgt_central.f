rtl/sgt_pkg.sv
rtl/sgt_ctrl_pkg.sv
rtl/sgt_record_pkg.sv
rtl/sgt_special_pkg.sv
rtl/sgt_sram_model.sv
rtl/sgt_sram_1p.sv
rtl/sgt_sync.sv
rtl/sgt_rst_sync.sv
rtl/sgt_crc32.sv
rtl/sgt_link_rx.sv
rtl/sgt_skew_fifo_gaps.sv
rtl/sgt_skew_fifo.sv
rtl/sgt_horizon.sv
rtl/sgt_merge_window.sv
rtl/sgt_merge_pins.sv
rtl/sgt_merge.sv
rtl/sgt_coinc_compare.sv
rtl/sgt_coinc.sv
rtl/sgt_cond.sv
rtl/sgt_sched_pending.sv
rtl/sgt_sched_special.sv
rtl/sgt_sched_flush.sv
rtl/sgt_throttle_emu.sv
rtl/sgt_throttle.sv
rtl/sgt_sched.sv
rtl/sgt_dist.sv
rtl/sgt_record_capture.sv
rtl/sgt_record_assembler.sv
rtl/sgt_record_buffer.sv
rtl/sgt_record_log.sv
rtl/sgt_record_output.sv
rtl/sgt_record.sv
rtl/sgt_stats_counter.sv
rtl/sgt_stats_sources.sv
rtl/sgt_stats_conditions.sv
rtl/sgt_stats_specials.sv
rtl/sgt_special_spill.sv
rtl/sgt_special_streams.sv
rtl/sgt_special.sv
rtl/sgt_stats.sv
rtl/sgt_ctrl_decision.sv
rtl/sgt_ctrl_rt.sv
rtl/sgt_ctrl.sv
rtl/sgt_core.sv
rtl/sgt_central.sv
