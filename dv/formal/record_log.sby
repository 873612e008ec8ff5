[tasks]
order
order_cover

[options]
order: mode prove
order: depth 1
order_cover: mode cover
order_cover: depth 12

[engines]
order: smtbmc bitwuzla
order_cover: smtbmc yices

[script]
order: read_slang sgt_pkg.sv sgt_record_pkg.sv sgt_record_log.sv record_log_props.sv --top record_log_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_record_pkg.sv sgt_record_log.sv record_log_props.sv --top record_log_props
prep -top record_log_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_log.sv
record_log_props.sv
