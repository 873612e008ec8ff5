[tasks]
slots
width16
width48

[options]
slots: mode bmc
width16: mode prove
width48: mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
slots: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=13
width16: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=16 -G ENTRIES=2 -G GAPS=2
width48: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=48 -G ENTRIES=2 -G GAPS=2
prep -top coinc_compare_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_coinc_compare.sv
coinc_compare_props.sv
