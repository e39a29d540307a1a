[tasks]
prove
fill

[options]
prove: mode prove
prove: depth 3
fill: mode bmc
fill: depth 90
fill: vcd_sim on
timeout 1500
multiclock off

[engines]
prove: smtbmc bitwuzla
fill: abc bmc3

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -G NumParents=2 -G NumChildren=4 -G PopStages=4 --top node_formal_tb tu_pkg.sv tu_node_pkg.sv formal_rams.sv tu_node_ram.sv tu_node_flags.sv tu_node_apply.sv tu_node_child_ram.sv tu_node_link.sv tu_node_view.sv tu_node_list.sv node_formal_tb.sv
prove: prep -top node_formal_tb
fill: read_slang -DSYNTHESIS -DFORMAL --top node_fill_tb tu_pkg.sv tu_node_pkg.sv formal_rams.sv tu_node_ram.sv tu_node_flags.sv tu_node_apply.sv tu_node_child_ram.sv tu_node_link.sv tu_node_view.sv tu_node_list.sv node_formal_tb.sv node_fill_tb.sv
fill: prep -top node_fill_tb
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
dv/formal/node/node_fill_tb.sv
