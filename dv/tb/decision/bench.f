--top-module tb_decision
-y rtl
-f rtl/sgt_central.f
dv/checkers/sgt_skew_fifo_checker.sv
dv/checkers/sgt_horizon_checker.sv
dv/checkers/sgt_merge_popped_record.sv
dv/checkers/sgt_merge_checker.sv
dv/checkers/sgt_merge_start_checker.sv
dv/checkers/sgt_merge_window_checker.sv
dv/checkers/sgt_coinc_checker.sv
dv/checkers/sgt_cond_checker.sv
dv/tb/decision/tb_decision.sv
dv/tb/decision/tb_decision.cpp
dv/model/decision_model.cpp
dv/tb/common/tb_main.cpp
