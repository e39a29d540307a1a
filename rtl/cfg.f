rtl/tu_cfg_recip.sv
rtl/tu_cfg.sv
