rtl/tu_node_ram.sv
rtl/tu_node_list.sv
rtl/tu_node_pause.sv
rtl/tu_node_insert.sv
rtl/tu_node_sched.sv
