[gold]
read_slang --top tu_shaper_level -G Entries=64 --blackboxed-module tu_init_sweep --blackboxed-module tu_ram_1r1w --blackboxed-module tu_shaper_refill --blackboxed-module tu_shaper_check --blackboxed-module tu_shaper_update --blackboxed-module tu_shaper_returns @CELLS@ @TREE@/rtl/tu_shaper_refill.sv @TREE@/rtl/tu_shaper_check.sv @TREE@/rtl/tu_shaper_update.sv @TREE@/rtl/tu_shaper_arm.sv @TREE@/rtl/tu_shaper_short.sv @TREE@/rtl/tu_shaper_events.sv @TREE@/rtl/tu_shaper_wheel.sv @TREE@/rtl/tu_shaper_returns.sv @GOLD@
prep -top tu_shaper_level
memory -nomap
async2sync

[gate]
read_slang --top tu_shaper_level -G Entries=64 --blackboxed-module tu_init_sweep --blackboxed-module tu_ram_1r1w --blackboxed-module tu_shaper_refill --blackboxed-module tu_shaper_check --blackboxed-module tu_shaper_update --blackboxed-module tu_shaper_returns @CELLS@ @TREE@/rtl/tu_shaper_refill.sv @TREE@/rtl/tu_shaper_check.sv @TREE@/rtl/tu_shaper_update.sv @TREE@/rtl/tu_shaper_arm.sv @TREE@/rtl/tu_shaper_short.sv @TREE@/rtl/tu_shaper_events.sv @TREE@/rtl/tu_shaper_wheel.sv @TREE@/rtl/tu_shaper_returns.sv @GATE@
prep -top tu_shaper_level
memory -nomap
async2sync

# The fault turns the cap compare of the CIR update from > to >=. When the previous
# bucket equals the burst less the step, the refill arm gives previous + step - charge,
# which is the burst less the charge of the cap arm in the same width, so cir_next
# keeps its value. That holds only while the three differences come from one burst,
# step and charge, so their registers are left to the partition that ends at cir_next
# and the proof takes two steps. The level is read at 64 entries, and the units it
# instantiates, which the fault leaves alone, as black boxes.
[match tu_shaper_level]
gold-nomatch cir_burst_less_step_q
gate-nomatch cir_burst_less_step_q
gold-nomatch cir_step_less_charge_q
gate-nomatch cir_step_less_charge_q
gold-nomatch cir_burst_less_charge_q
gate-nomatch cir_burst_less_charge_q

[strategy sat]
use sat
depth 2
