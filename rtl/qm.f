rtl/tu_qm_free.sv
rtl/tu_qm.sv
