dv/tb/common/reset_sync.vlt
dv/checkers/sgt_coinc_checker.sv
dv/checkers/sgt_cond_checker.sv
dv/checkers/sgt_dist_checker.sv
dv/checkers/sgt_horizon_checker.sv
dv/checkers/sgt_link_rx_checker.sv
dv/checkers/sgt_merge_popped_record.sv
dv/checkers/sgt_merge_checker.sv
dv/checkers/sgt_merge_start_checker.sv
dv/checkers/sgt_merge_window_checker.sv
dv/checkers/sgt_record_checker.sv
dv/checkers/sgt_sched_checker.sv
dv/checkers/sgt_skew_fifo_checker.sv
dv/model/link_phy.cpp
dv/model/frontend_model.cpp
dv/model/decision_model.cpp
dv/model/sched_model.cpp
dv/model/record_model.cpp
dv/tb/common/apb.cpp
dv/tb/common/settings.cpp
dv/tb/common/front_feed.cpp
dv/tb/common/tb_main.cpp
