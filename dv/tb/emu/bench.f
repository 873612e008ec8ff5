--top-module sgt_throttle_emu
rtl/sgt_pkg.sv
rtl/sgt_ctrl_pkg.sv
rtl/sgt_throttle_emu.sv
dv/checkers/sgt_throttle_emu_checker.sv
dv/tb/emu/tb_emu.cpp
dv/model/throttle_model.cpp
