[tasks]
bmc

[options]
mode bmc
depth 20
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top qm_formal_tb tu_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
prep -top qm_formal_tb

[files]
rtl/tu_pkg.sv
dv/formal/qm/formal_rams.sv
rtl/tu_init_sweep.sv
rtl/tu_qm_free.sv
rtl/tu_qm.sv
dv/formal/qm/qm_formal_tb.sv
