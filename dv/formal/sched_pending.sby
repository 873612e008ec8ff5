[tasks]
queue
queue_cover

[options]
queue: mode prove
queue: depth 2
queue_cover: mode cover
queue_cover: depth 20

[engines]
smtbmc yices

[script]
queue: read_slang sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sched_pending_props.sv --top sched_pending_props
queue_cover: read_slang -D COVER sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sched_pending_props.sv --top sched_pending_props
prep -top sched_pending_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_sched_pending.sv
sched_pending_props.sv
