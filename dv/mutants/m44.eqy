[gold]
read_slang --top tu_tick @GOLD@
prep -top tu_tick

[gate]
read_slang --top tu_tick @GATE@
prep -top tu_tick

[strategy sat]
use sat
depth 1
