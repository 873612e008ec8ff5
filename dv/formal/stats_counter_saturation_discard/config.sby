[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -G LIVE_STEP_W=2 -G BANK_STEP_W=1 -G FLUSH_STEPS=1 -G FLUSH_STEP_W=8 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
prep -top stats_counter_props

[files]
../../rtl/sgt_stats_counter.sv
stats_counter_props.sv
dv/checkers/sgt_flush_count.svh ../checkers/sgt_flush_count.svh
