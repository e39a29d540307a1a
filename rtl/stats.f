rtl/tu_stats_bank.sv
rtl/tu_stats.sv
