--top-module sgt_central
-f rtl/sgt_central.f
-f dv/tb/common/core.f
dv/checkers/sgt_throttle_checker.sv
dv/checkers/sgt_throttle_emu_checker.sv
dv/checkers/sgt_ctrl_checker.sv
dv/checkers/sgt_stats_checker.sv
dv/checkers/sgt_stats_counter_checker.sv
dv/checkers/sgt_core_checker.sv
dv/tb/top/top_bench.cpp
dv/tb/top/admission_tracker.cpp
dv/tb/top/tests_base.cpp
dv/tb/top/tests_spill.cpp
dv/tb/top/tests_ctrl.cpp
dv/tb/top/tests_throttle.cpp
dv/tb/top/tests_special.cpp
dv/tb/top/tests_discard.cpp
dv/tb/top/tests_stats.cpp
dv/tb/top/tests_lag.cpp
dv/model/throttle_model.cpp
dv/model/special_model.cpp
dv/model/stats_model.cpp
