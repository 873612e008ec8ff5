[tasks]
never_ahead
late_state

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
never_ahead: read_slang -D PROOF_HORIZON sgt_pkg.sv sgt_horizon.sv horizon_props.sv --top horizon_props
late_state: read_slang -D PROOF_LATE sgt_pkg.sv sgt_horizon.sv horizon_props.sv --top horizon_props
prep -top horizon_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_horizon.sv
horizon_props.sv
