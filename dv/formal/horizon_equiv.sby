[tasks]
sources8

[options]
mode prove
depth 2

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -G SOURCES=8 sgt_pkg.sv sgt_horizon.sv horizon_reference.sv horizon_equiv_props.sv --top horizon_equiv_props
prep -top horizon_equiv_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_horizon.sv
horizon_reference.sv
horizon_equiv_props.sv
dv/formal/horizon_environment.svh horizon_environment.svh
