--top-module sgt_local
-f rtl/sgt_local.f
dv/tb/common/reset_sync.vlt
dv/checkers/sgt_ctrl_checker.sv
dv/checkers/sgt_stats_checker.sv
dv/checkers/sgt_stats_counter_checker.sv
dv/tb/local_regs/tb_local_regs.cpp
dv/tb/common/tb_main.cpp
