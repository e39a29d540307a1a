rtl/tu_pkg.sv
rtl/tu_macro_pkg.sv
rtl/tu_init_sweep.sv
rtl/tu_ram_1rw.sv
rtl/tu_ram_1r1w.sv
-f rtl/qm.f
rtl/tu_qm_formal.sv
