# The timeline task asserts both groups of sched_bound_props.sv and assumes the groups of
# sched_props.sv one cycle before, as the tasks of sched.sby prove them.
[tasks]
timeline
timeline_cover

[options]
timeline: mode prove
timeline: depth 1
timeline_cover: mode cover
timeline_cover: depth 16

[engines]
timeline: smtbmc bitwuzla
timeline_cover: smtbmc yices

[script]
timeline: read_slang -D PROVE_GROUPS=101,102 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv sched_bound_props.sv --top sched_props
timeline_cover: read_slang -D COVER sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv sched_bound_props.sv --top sched_props
prep -top sched_props
memory_map
opt -fast

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_ctrl_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_sched_pending.sv
../../rtl/sgt_sched_special.sv
../../rtl/sgt_sched_flush.sv
../../rtl/sgt_sched.sv
invariant.svh
sched_props.sv
sched_bound_props.sv
