rtl/tu_shaper_recip.sv
rtl/tu_shaper_rate.sv
rtl/tu_shaper_refill.sv
rtl/tu_shaper_check.sv
rtl/tu_shaper_update.sv
rtl/tu_shaper_arm.sv
rtl/tu_shaper_short.sv
rtl/tu_shaper_events.sv
rtl/tu_shaper_wheel.sv
rtl/tu_shaper_returns.sv
rtl/tu_shaper_level.sv
rtl/tu_shaper_control.sv
rtl/tu_shaper.sv
