[tasks]
prove

[options]
prove: mode prove
prove: depth 3
timeout 1500
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -G NumParents=2 -G NumChildren=4 -G PopStages=4 -G CheckQueueRoom=0 --top node_formal_tb tu_pkg.sv tu_node_pkg.sv formal_rams.sv tu_node_ram.sv tu_node_flags.sv tu_node_apply.sv tu_node_child_ram.sv tu_node_link.sv tu_node_view.sv tu_node_list.sv node_formal_tb.sv
prep -top node_formal_tb
opt -fast

[files]
rtl/tu_pkg.sv
rtl/tu_node_pkg.sv
dv/formal/qm/formal_rams.sv
rtl/tu_node_ram.sv
rtl/tu_node_flags.sv
rtl/tu_node_apply.sv
rtl/tu_node_child_ram.sv
rtl/tu_node_link.sv
rtl/tu_node_view.sv
rtl/tu_node_list.sv
dv/formal/node/node_formal_tb.sv
