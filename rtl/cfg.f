rtl/tu_cfg_recip.sv
rtl/tu_cfg_batch.sv
rtl/tu_cfg.sv
