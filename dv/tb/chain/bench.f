--top-module tb_chain
-f rtl/sgt_central.f
rtl/sgt_link_tx_track.sv
rtl/sgt_link_tx.sv
rtl/sgt_local.sv
dv/checkers/sgt_coinc_checker.sv
dv/checkers/sgt_cond_checker.sv
dv/checkers/sgt_dist_checker.sv
dv/checkers/sgt_horizon_checker.sv
dv/checkers/sgt_link_rx_checker.sv
dv/checkers/sgt_merge_checker.sv
dv/checkers/sgt_record_checker.sv
dv/checkers/sgt_sched_checker.sv
dv/checkers/sgt_skew_fifo_checker.sv
dv/checkers/sgt_link_tx_checker.sv
dv/checkers/sgt_link_tx_track_checker.sv
dv/tb/chain/tb_chain.sv
dv/tb/chain/chain_bench.cpp
dv/tb/chain/tests_chain.cpp
dv/model/link_phy.cpp
dv/model/frontend_model.cpp
dv/model/decision_model.cpp
dv/model/sched_model.cpp
dv/model/record_model.cpp
dv/model/link_tx_model.cpp
dv/tb/common/apb.cpp
dv/tb/common/settings.cpp
dv/tb/common/tb_main.cpp
