[gold]
read_slang --top tu_shaper_check @CELLS@ @GOLD@
prep -top tu_shaper_check
memory -nomap
async2sync

[gate]
read_slang --top tu_shaper_check @CELLS@ @GATE@
prep -top tu_shaper_check
memory -nomap
async2sync

# The fault is in the reset value of burst_ok_q, which is read only while
# newer_same_q is set, and both registers are loaded on the first edge after
# reset. They are left to the partition that ends at ok_q.
[match tu_shaper_check]
gold-nomatch burst_ok_q
gate-nomatch burst_ok_q
gold-nomatch newer_same_q
gate-nomatch newer_same_q

[strategy sat]
use sat
depth 5
