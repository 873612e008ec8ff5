--top-module tb_chain
-f rtl/sgt_central.f
rtl/sgt_link_tx_track.sv
rtl/sgt_link_tx.sv
rtl/sgt_local.sv
-f dv/tb/common/core.f
dv/checkers/sgt_link_tx_checker.sv
dv/checkers/sgt_link_tx_track_checker.sv
dv/tb/chain/tb_chain.sv
dv/tb/chain/chain_bench.cpp
dv/tb/chain/tests_chain.cpp
dv/model/link_tx_model.cpp
