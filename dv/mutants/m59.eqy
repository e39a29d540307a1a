[gold]
read_slang --top tu_shaper_control --blackboxed-module tu_shaper_recip --blackboxed-module tu_shaper_rate @CELLS@ @TREE@/rtl/tu_shaper_recip.sv @TREE@/rtl/tu_shaper_rate.sv @GOLD@
prep -top tu_shaper_control
memory -nomap
async2sync

[gate]
read_slang --top tu_shaper_control --blackboxed-module tu_shaper_recip --blackboxed-module tu_shaper_rate @CELLS@ @TREE@/rtl/tu_shaper_recip.sv @TREE@/rtl/tu_shaper_rate.sv @GATE@
prep -top tu_shaper_control
memory -nomap
async2sync

# The fault adds the subscriber count to a group entry's index where the design
# subtracts it. The two node numbers differ by twice the count, 8,192 at the product
# size, and the control passes each level only the low bits of its width, 9 for the
# groups, so the register that holds the number is left to the partition that ends
# at the level outputs. The control is read at the product size, and the rate and
# reciprocal units, which the fault leaves alone, as black boxes.
[match tu_shaper_control]
gold-nomatch request_node_q
gate-nomatch request_node_q

[strategy sat]
use sat
depth 2
