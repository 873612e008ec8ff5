# running in stats_counter_saturation_discard/src/
read_slang -G LIVE_STEP_W=2 -G BANK_STEP_W=1 -G FLUSH_STEPS=1 -G FLUSH_STEP_W=8 sgt_stats_counter.sv stats_counter_props.sv --top stats_counter_props
prep -top stats_counter_props

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
