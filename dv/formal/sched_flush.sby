[tasks]
epochs

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sched_flush.sv sched_flush_props.sv --top sched_flush_props
prep -top sched_flush_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_ctrl_pkg.sv
../../rtl/sgt_sched_flush.sv
sched_flush_props.sv
