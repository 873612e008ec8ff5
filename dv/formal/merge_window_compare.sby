[tasks]
newest
beyond

[options]
newest: mode prove
newest: depth 2
beyond: mode prove
beyond: depth 1

[engines]
newest: smtbmc yices
beyond: smtbmc yices

[script]
newest: read_slang -D PROOF_NEWEST sgt_pkg.sv sgt_merge_window.sv merge_window_compare_props.sv --top merge_window_compare_props
beyond: read_slang -D PROOF_BEYOND sgt_pkg.sv sgt_merge_window.sv merge_window_compare_props.sv --top merge_window_compare_props
prep -top merge_window_compare_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_window.sv
merge_window_compare_props.sv
