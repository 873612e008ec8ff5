--top-module tb_special
-f rtl/sgt_central.f
dv/checkers/sgt_special_checker.sv
dv/tb/special/tb_special.sv
dv/tb/special/tb_special.cpp
dv/tb/common/tb_main.cpp
