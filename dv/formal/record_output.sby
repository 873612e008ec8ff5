[tasks]
stream

[options]
stream: mode prove
stream: depth 1

[engines]
stream: smtbmc yices

[script]
stream: read_slang sgt_pkg.sv sgt_record_pkg.sv sgt_record_output.sv record_output_props.sv --top record_output_props
prep -top record_output_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_output.sv
record_output_props.sv
