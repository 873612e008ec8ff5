# The control block with the model of its boundary outputs bound in, each asserted equal from reset.
# The swapped task checks the retimed block against the previous output and must fail.
[tasks]
new
old
swapped
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 16
swapped: expect fail

[engines]
smtbmc bitwuzla

[script]
new: read_slang -G NUM_SOURCES=2 -D NEXT_TIME=1 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_ctrl_decision.sv sgt_ctrl_rt.sv sgt_ctrl.sv ctrl_boundary_model.sv ctrl_boundary_props.sv --top sgt_ctrl
cover: read_slang -G NUM_SOURCES=2 -D NEXT_TIME=1 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_ctrl_decision.sv sgt_ctrl_rt.sv sgt_ctrl.sv ctrl_boundary_model.sv ctrl_boundary_props.sv --top sgt_ctrl
old: read_slang -G NUM_SOURCES=2 -D NEXT_TIME=0 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_ctrl_decision.sv sgt_ctrl_rt.sv sgt_ctrl_old.sv ctrl_boundary_model.sv ctrl_boundary_props.sv --top sgt_ctrl
swapped: read_slang -G NUM_SOURCES=2 -D NEXT_TIME=0 sgt_pkg.sv sgt_ctrl_pkg.sv sgt_ctrl_decision.sv sgt_ctrl_rt.sv sgt_ctrl.sv ctrl_boundary_model.sv ctrl_boundary_props.sv --top sgt_ctrl
prep -top sgt_ctrl -flatten
memory_map
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w sgt_ctrl
opt_clean

[files]
rtl/sgt_pkg.sv
rtl/sgt_ctrl_pkg.sv
rtl/sgt_ctrl_decision.sv
rtl/sgt_ctrl_rt.sv
rtl/sgt_ctrl.sv
sgt_ctrl_old.sv
ctrl_boundary_model.sv
ctrl_boundary_props.sv
