[tasks]
entries
gaps
width16
width48

[options]
entries: mode bmc
gaps: mode bmc
width16: mode prove
width48: mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
entries: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=13 -G GAPS=1
gaps: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=13 -G ENTRIES=1
width16: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=16 -G ENTRIES=2 -G GAPS=2
width48: read_slang sgt_pkg.sv sgt_coinc_compare.sv coinc_compare_props.sv --top coinc_compare_props -G TIME_BITS=48 -G ENTRIES=2 -G GAPS=2
prep -top coinc_compare_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_coinc_compare.sv
coinc_compare_props.sv
