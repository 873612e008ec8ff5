--top-module sgt_central
-f rtl/sgt_central.f
dv/checkers/sgt_coinc_checker.sv
dv/checkers/sgt_cond_checker.sv
dv/checkers/sgt_dist_checker.sv
dv/checkers/sgt_horizon_checker.sv
dv/checkers/sgt_link_rx_checker.sv
dv/checkers/sgt_merge_checker.sv
dv/checkers/sgt_record_checker.sv
dv/checkers/sgt_sched_checker.sv
dv/checkers/sgt_skew_fifo_checker.sv
dv/checkers/sgt_throttle_checker.sv
dv/checkers/sgt_throttle_emu_checker.sv
dv/checkers/sgt_ctrl_checker.sv
dv/checkers/sgt_stats_checker.sv
dv/checkers/sgt_stats_counter_checker.sv
dv/tb/top/top_bench.cpp
dv/tb/top/tests_base.cpp
dv/tb/top/tests_spill.cpp
dv/tb/top/tests_ctrl.cpp
dv/model/link_phy.cpp
dv/model/frontend_model.cpp
dv/model/decision_model.cpp
dv/model/sched_model.cpp
dv/model/record_model.cpp
dv/tb/top/tests_throttle.cpp
dv/tb/top/tests_special.cpp
dv/model/throttle_model.cpp
dv/model/special_model.cpp
dv/model/stats_model.cpp
dv/tb/common/apb.cpp
dv/tb/common/settings.cpp
dv/tb/common/tb_main.cpp
