[tasks]
width16
width48

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
width16: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=16
width48: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=48 -G ENTRIES=2 -G GAPS=2
prep -top coinc_compare_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_coinc_compare.sv
coinc_compare_props.sv
