[tasks]
saturation

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
prep -top stats_counter_props

[files]
../../rtl/sgt_stats_counter.sv
stats_counter_props.sv
