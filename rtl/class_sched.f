rtl/tu_class_pick.sv
rtl/tu_class_rounds.sv
rtl/tu_class_resolve.sv
rtl/tu_class_sched.sv
