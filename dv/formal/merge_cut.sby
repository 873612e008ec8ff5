[tasks]
late
late_cover

[options]
late: mode bmc
late: depth 12
late_cover: mode cover
late_cover: depth 12

[engines]
smtbmc yices

[script]
late: read_slang sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_cut_props.sv --top merge_cut_props
late_cover: read_slang -D COVER sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_cut_props.sv --top merge_cut_props
prep -top merge_cut_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_window.sv
../../rtl/sgt_merge_pins.sv
../../rtl/sgt_merge.sv
merge_cut_props.sv
