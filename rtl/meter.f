rtl/tu_meter.sv
