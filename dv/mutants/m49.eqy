[gold]
read_slang --top tu_node_choose @CELLS@ @TREE@/rtl/tu_node_pkg.sv @GOLD@
prep -top tu_node_choose
memory -nomap
async2sync

[gate]
read_slang --top tu_node_choose @CELLS@ @TREE@/rtl/tu_node_pkg.sv @GATE@
prep -top tu_node_choose
memory -nomap
async2sync

# Counting up from the load value of 4 in three bits reaches 0 after four steps,
# as counting down does, so only waiting_q is seen. The counter and waiting_q are
# left to the partitions that end at the S2 pick, and 12 steps cover a window.
[match tu_node_choose]
gold-nomatch waiting_count_q
gate-nomatch waiting_count_q
gold-nomatch waiting_q
gate-nomatch waiting_q

[strategy sat]
use sat
depth 12
