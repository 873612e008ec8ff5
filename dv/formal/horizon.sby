[tasks]
never_ahead
late_state

[options]
mode prove
never_ahead: depth 1
late_state: depth 8

[engines]
never_ahead: smtbmc --nopresat bitwuzla
late_state: smtbmc yices

[script]
never_ahead: read_slang -D PROOF_HORIZON sgt_pkg.sv sgt_horizon.sv horizon_props.sv --top horizon_props
late_state: read_slang -D PROOF_LATE sgt_pkg.sv sgt_horizon.sv horizon_props.sv --top horizon_props
prep -top horizon_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_horizon.sv
horizon_props.sv
dv/formal/horizon_environment.svh horizon_environment.svh
