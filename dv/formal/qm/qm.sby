[tasks]
descriptors4
descriptors16

[options]
mode prove
depth 2
multiclock off
descriptors4: timeout 900
descriptors16: timeout 600

[engines]
smtbmc bitwuzla

[script]
descriptors4: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=4 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
descriptors16: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=16 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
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
