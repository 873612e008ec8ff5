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
order: read_slang sgt_pkg.sv sgt_merge_window.sv merge_window_props.sv --top merge_window_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_merge_window.sv merge_window_props.sv --top merge_window_props
prep -top merge_window_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_window.sv
merge_window_props.sv
