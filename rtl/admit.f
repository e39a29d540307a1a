rtl/tu_admit.sv
