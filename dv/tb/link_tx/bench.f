--top-module sgt_link_tx
rtl/sgt_pkg.sv
rtl/sgt_crc32.sv
rtl/sgt_link_tx.sv
dv/checkers/sgt_link_tx_checker.sv
dv/tb/link_tx/tb_link_tx.cpp
dv/model/link_tx_model.cpp
dv/tb/common/tb_main.cpp
