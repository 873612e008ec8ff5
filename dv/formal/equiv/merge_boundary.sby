# The retimed merge against the previous one, both behind the control block model, with every output
# and every register of the same name asserted equal from reset. The last two tasks change the
# design and must fail.
[tasks]
sources1
sources2
late_time
ref_take

[options]
mode prove
depth 4
late_time: expect fail
ref_take: expect fail

[engines]
smtbmc bitwuzla

[script]
~sources2: read_slang -G NUM_SOURCES=1 -G NEXT_TIME=0 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge_old.sv ctrl_boundary_model.sv merge_boundary_env.sv
sources2: read_slang -G NUM_SOURCES=2 -G NEXT_TIME=0 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge_old.sv ctrl_boundary_model.sv merge_boundary_env.sv
prep -top merge_boundary_env -flatten
memory_map
opt_clean
rename merge_boundary_env old
design -stash old_design

sources1: read_slang -G NUM_SOURCES=1 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv ctrl_boundary_model.sv merge_boundary_env.sv
sources2: read_slang -G NUM_SOURCES=2 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv ctrl_boundary_model.sv merge_boundary_env.sv
late_time: read_slang -G NUM_SOURCES=1 -G NEXT_TIME=0 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv ctrl_boundary_model.sv merge_boundary_env.sv
ref_take: read_slang -G NUM_SOURCES=1 --top merge_boundary_env sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge_ref_take.sv ctrl_boundary_model.sv merge_boundary_env.sv
prep -top merge_boundary_env -flatten
memory_map
opt_clean
rename merge_boundary_env new
design -stash new_design

design -copy-from old_design -as old old
design -copy-from new_design -as new new
expose -dff -shared old new
miter -equiv -flatten -make_assert -make_outputs old new miter
hierarchy -top miter
async2sync
sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -w miter
opt_clean

[files]
rtl/sgt_pkg.sv
rtl/sgt_merge_window.sv
rtl/sgt_merge_pins.sv
rtl/sgt_merge.sv
sgt_merge_old.sv
sgt_merge_ref_take.sv
ctrl_boundary_model.sv
merge_boundary_env.sv
