[tasks]
stream
order
beats

[options]
stream: mode prove
stream: depth 1
order: mode prove
order: depth 1
beats: mode prove
beats: depth 1

[engines]
stream: smtbmc yices
order: smtbmc yices
beats: smtbmc bitwuzla

[script]
stream: read_slang sgt_pkg.sv sgt_record_pkg.sv sgt_record_output.sv record_output_props.sv --top record_output_props
order: read_slang -D PROOF_ORDER sgt_pkg.sv sgt_record_pkg.sv sgt_record_output.sv record_output_props.sv --top record_output_props
beats: read_slang -D PROOF_BEATS sgt_pkg.sv sgt_record_pkg.sv sgt_record_output.sv record_output_props.sv --top record_output_props
prep -top record_output_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_output.sv
record_output_props.sv
