[tasks]
space

[options]
space: mode prove
space: depth 1

[engines]
space: smtbmc yices

[script]
space: read_slang sgt_pkg.sv sgt_record_pkg.sv sgt_record_capture.sv record_capture_props.sv --top record_capture_props
prep -top record_capture_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_capture.sv
record_capture_props.sv
