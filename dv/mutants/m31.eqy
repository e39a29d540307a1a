[gold]
read_slang --top tu_meter @CELLS@ @GOLD@
prep -top tu_meter
memory -nomap

[gate]
read_slang --top tu_meter @CELLS@ @GATE@
prep -top tu_meter
memory -nomap

# The fault sits in the refill cap, so the cap's nets are left to the partition
# that ends at the meter state.
[match tu_meter]
gold-nomatch over_c
gate-nomatch over_c
gold-nomatch room_c
gate-nomatch room_c
gold-nomatch short_c
gate-nomatch short_c
gold-nomatch tc_full
gate-nomatch tc_full

[strategy sat]
use sat
depth 1
