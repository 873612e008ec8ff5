[tasks]
saturation
saturation_single
saturation_flush
saturation_copy
saturation_copy_single
saturation_discard

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
saturation: read_slang -G LIVE_STEP_W=13 -G BANK_STEP_W=13 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
saturation_single: read_slang -G LIVE_STEP_W=1 -G BANK_STEP_W=1 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
saturation_flush: read_slang -G LIVE_STEP_W=1 -G BANK_STEP_W=1 -G FLUSH_STEPS=1 -G FLUSH_STEP_W=14 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
saturation_copy: read_slang -G LIVE_STEP_W=4 -G BANK_STEP_W=1 -G BANK_STEPS=0 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
saturation_copy_single: read_slang -G LIVE_STEP_W=1 -G BANK_STEP_W=1 -G BANK_STEPS=0 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
saturation_discard: read_slang -G LIVE_STEP_W=2 -G BANK_STEP_W=1 -G FLUSH_STEPS=1 -G FLUSH_STEP_W=8 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
prep -top stats_counter_props

[files]
../../rtl/sgt_stats_counter.sv
stats_counter_props.sv
dv/checkers/sgt_flush_count.svh ../checkers/sgt_flush_count.svh
