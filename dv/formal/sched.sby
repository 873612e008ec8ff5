# Every invariant group of sched_props.sv is asserted in exactly one task. The queue task assumes
# no other group.
[tasks]
queue
timeline_spacing
timeline_order
timeline_release
timeline_lead
timeline_track
timeline_prefetch
timeline_reads
timeline_rows
timeline_chain
timeline_first
timeline_push
timeline_tail
timeline_gap
timeline_calib
timeline_apart
timeline_stored

[options]
mode prove
queue: depth 2
timeline_spacing: depth 1
timeline_order: depth 1
timeline_release: depth 1
timeline_lead: depth 1
timeline_track: depth 1
timeline_prefetch: depth 1
timeline_reads: depth 1
timeline_rows: depth 1
timeline_chain: depth 1
timeline_first: depth 1
timeline_push: depth 1
timeline_tail: depth 1
timeline_gap: depth 1
timeline_calib: depth 1
timeline_apart: depth 1
timeline_stored: depth 1

[engines]
queue: smtbmc yices
timeline_spacing: smtbmc bitwuzla
timeline_order: smtbmc bitwuzla
timeline_release: smtbmc bitwuzla
timeline_lead: smtbmc bitwuzla
timeline_track: smtbmc bitwuzla
timeline_prefetch: smtbmc bitwuzla
timeline_reads: smtbmc bitwuzla
timeline_rows: smtbmc bitwuzla
timeline_chain: smtbmc bitwuzla
timeline_first: smtbmc bitwuzla
timeline_push: smtbmc bitwuzla
timeline_tail: smtbmc bitwuzla
timeline_gap: smtbmc bitwuzla
timeline_calib: smtbmc bitwuzla
timeline_apart: smtbmc bitwuzla
timeline_stored: smtbmc bitwuzla

[script]
queue: read_slang -D PROVE_GROUPS=4,5 -D PROVE_ALONE sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_spacing: read_slang -D PROVE_GROUPS=1 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_order: read_slang -D PROVE_GROUPS=2 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_release: read_slang -D PROVE_GROUPS=3 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_lead: read_slang -D PROVE_GROUPS=6 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_track: read_slang -D PROVE_GROUPS=7 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_prefetch: read_slang -D PROVE_GROUPS=8 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_reads: read_slang -D PROVE_GROUPS=9 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_rows: read_slang -D PROVE_GROUPS=10 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_chain: read_slang -D PROVE_GROUPS=11 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_first: read_slang -D PROVE_GROUPS=12 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_push: read_slang -D PROVE_GROUPS=13 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_tail: read_slang -D PROVE_GROUPS=14 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_gap: read_slang -D PROVE_GROUPS=15 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_calib: read_slang -D PROVE_GROUPS=16 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_apart: read_slang -D PROVE_GROUPS=17 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
timeline_stored: read_slang -D PROVE_GROUPS=18 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_sched_pending.sv sgt_sched_special.sv sgt_sched_flush.sv sgt_sched.sv sched_props.sv --top sched_props
prep -top sched_props
timeline_spacing: memory_map
timeline_spacing: opt -fast
timeline_order: memory_map
timeline_order: opt -fast
timeline_release: memory_map
timeline_release: opt -fast
timeline_lead: memory_map
timeline_lead: opt -fast
timeline_track: memory_map
timeline_track: opt -fast
timeline_prefetch: memory_map
timeline_prefetch: opt -fast
timeline_reads: memory_map
timeline_reads: opt -fast
timeline_rows: memory_map
timeline_rows: opt -fast
timeline_chain: memory_map
timeline_chain: opt -fast
timeline_first: memory_map
timeline_first: opt -fast
timeline_push: memory_map
timeline_push: opt -fast
timeline_tail: memory_map
timeline_tail: opt -fast
timeline_gap: memory_map
timeline_gap: opt -fast
timeline_calib: memory_map
timeline_calib: opt -fast
timeline_apart: memory_map
timeline_apart: opt -fast
timeline_stored: memory_map
timeline_stored: opt -fast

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
