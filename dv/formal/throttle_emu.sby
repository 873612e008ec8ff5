[tasks]
release
release_cover
projection
projection_cover
drop
drop_cover

[options]
release: mode prove
release: depth 4
release_cover: mode cover
release_cover: depth 16
projection: mode prove
projection: depth 4
projection_cover: mode cover
projection_cover: depth 24
drop: mode prove
drop: depth 4
drop_cover: mode cover
drop_cover: depth 24

[engines]
release: smtbmc yices
release_cover: smtbmc yices
projection: smtbmc yices
projection_cover: smtbmc yices
drop: smtbmc bitwuzla
drop_cover: smtbmc yices

[script]
release: read_slang -D PROOF_RELEASE sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props -G DEPTH_MAX=8 -G READOUT_MAX=8
release_cover: read_slang -D PROOF_RELEASE -D COVER sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props -G DEPTH_MAX=8 -G READOUT_MAX=8
projection: read_slang -D PROOF_PROJECTION sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props
projection_cover: read_slang -D PROOF_PROJECTION -D COVER sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props
drop: read_slang -D PROOF_DROP sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props
drop_cover: read_slang -D PROOF_DROP -D COVER sgt_pkg.sv sgt_ctrl_pkg.sv sgt_throttle_emu.sv throttle_emu_props.sv --top throttle_emu_props
prep -top throttle_emu_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_ctrl_pkg.sv
../../rtl/sgt_throttle_emu.sv
throttle_emu_props.sv
