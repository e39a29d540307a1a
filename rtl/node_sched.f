rtl/tu_node_pkg.sv
rtl/tu_node_ram.sv
rtl/tu_node_flags.sv
rtl/tu_node_apply.sv
rtl/tu_node_child_ram.sv
rtl/tu_node_link.sv
rtl/tu_node_view.sv
rtl/tu_node_list.sv
rtl/tu_node_pause.sv
rtl/tu_node_channel.sv
rtl/tu_node_insert.sv
rtl/tu_node_choose.sv
rtl/tu_node_pipe.sv
rtl/tu_node_sched.sv
