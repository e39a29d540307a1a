rtl/tu_admit_check.sv
rtl/tu_admit.sv
