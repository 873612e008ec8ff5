[tasks]
apart_y_m
stored_y_m
release_y_m
track_y_m
rows_y_m
reads_y_m
gap_y_m
calib_y_m

[options]
mode prove
apart_y_m: depth 1
stored_y_m: depth 1
release_y_m: depth 1
track_y_m: depth 1
rows_y_m: depth 1
reads_y_m: depth 1
gap_y_m: depth 1
calib_y_m: depth 1

[engines]
apart_y_m: smtbmc yices
stored_y_m: smtbmc yices
release_y_m: smtbmc yices
track_y_m: smtbmc yices
rows_y_m: smtbmc yices
reads_y_m: smtbmc yices
gap_y_m: smtbmc yices
calib_y_m: smtbmc yices

[script]
apart_y_m: read_slang -D TIMELINE -D PROOF_APART  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
stored_y_m: read_slang -D TIMELINE -D PROOF_STORED  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
release_y_m: read_slang -D TIMELINE -D PROOF_RELEASE  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
track_y_m: read_slang -D TIMELINE -D PROOF_TRACK  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
rows_y_m: read_slang -D TIMELINE -D PROOF_ROWS  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
reads_y_m: read_slang -D TIMELINE -D PROOF_READS  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
gap_y_m: read_slang -D TIMELINE -D PROOF_GAP  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
calib_y_m: read_slang -D TIMELINE -D PROOF_CALIB  sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
prep -top sched_props
apart_y_m: memory_map
apart_y_m: opt -fast
stored_y_m: memory_map
stored_y_m: opt -fast
release_y_m: memory_map
release_y_m: opt -fast
track_y_m: memory_map
track_y_m: opt -fast
rows_y_m: memory_map
rows_y_m: opt -fast
reads_y_m: memory_map
reads_y_m: opt -fast
gap_y_m: memory_map
gap_y_m: opt -fast
calib_y_m: memory_map
calib_y_m: opt -fast

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_ctrl_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_sched_pending.sv
../../rtl/sgt_sched_special.sv
../../rtl/sgt_sched_flush.sv
../../rtl/sgt_sched.sv
sched_props.sv
