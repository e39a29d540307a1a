rtl/tu_port.sv
