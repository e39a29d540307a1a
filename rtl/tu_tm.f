rtl/tu_pkg.sv
-f rtl/cells.f
-f rtl/admit.f
-f rtl/qm.f
-f rtl/class_sched.f
-f rtl/node_sched.f
-f rtl/port.f
-f rtl/cfg.f
rtl/tu_tm.sv
