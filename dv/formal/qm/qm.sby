[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove
prove: timeout 600
prove: depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -DFORMAL --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
prep -top qm_formal_tb
opt -fast

[files]
rtl/tu_pkg.sv
rtl/tu_macro_pkg.sv
dv/formal/qm/formal_rams.sv
rtl/tu_init_sweep.sv
rtl/tu_qm_free.sv
rtl/tu_qm.sv
dv/formal/qm/qm_formal_tb.sv
