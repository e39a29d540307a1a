--timescale 1ns/1ps
+incdir+dv/tests
+incdir+dv/model
-f rtl/tu_tm.f
dv/model/tu_model_pkg.sv
dv/tb/tu_tb_if.sv
dv/tb/tu_tb_pkg.sv
dv/tb/tu_tests_pkg.sv
dv/tb/tb_top.sv
dv/tb/tu_regs_dpi.c
dv/tb/tu_tb_dpi.cpp
