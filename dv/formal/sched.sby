[tasks]
queue
timeline

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
queue: read_slang -D PROOF_QUEUE sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline: read_slang -D TIMELINE -D PROOF_SPACING -D PROOF_ORDER -D PROOF_RELEASE sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
prep -top sched_props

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
