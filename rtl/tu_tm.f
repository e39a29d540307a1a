rtl/tu_pkg.sv
-f rtl/cells.f
-f rtl/meter.f
-f rtl/admit.f
-f rtl/qm.f
-f rtl/class_sched.f
-f rtl/node_sched.f
-f rtl/port.f
-f rtl/shaper.f
-f rtl/cfg.f
-f rtl/stats.f
rtl/tu_tm.sv
