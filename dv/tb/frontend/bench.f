--top-module sgt_frontend_tb
-f rtl/sgt_central.f
dv/tb/frontend/sgt_frontend_tb.sv
dv/checkers/sgt_link_rx_checker.sv
dv/checkers/sgt_skew_fifo_checker.sv
dv/tb/frontend/tb_frontend.cpp
dv/model/link_phy.cpp
dv/model/frontend_model.cpp
dv/tb/common/tb_main.cpp
