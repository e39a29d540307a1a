rtl/tu_rst_sync.sv
rtl/tu_fifo.sv
rtl/tu_macro_pkg.sv
rtl/tu_init_sweep.sv
rtl/tu_tick.sv
rtl/tu_ram_1rw.sv
rtl/tu_ram_1r1w.sv
rtl/tu_ram_1rw_macro.sv
rtl/tu_ram_1r1w_macro.sv
