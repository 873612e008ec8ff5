[tasks]
rows

[options]
rows: mode prove
rows: depth 1

[engines]
rows: smtbmc yices

[script]
rows: read_slang sgt_pkg.sv sgt_record_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_record_buffer.sv record_buffer_props.sv --top record_buffer_props
prep -top record_buffer_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_record_buffer.sv
record_buffer_props.sv
