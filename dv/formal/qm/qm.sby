[tasks]
bounded16
descriptors4
descriptors16
reach16
free16

[options]
bounded16: mode bmc
bounded16: depth 10
descriptors4: mode prove
descriptors4: depth 2
descriptors4: timeout 900
descriptors16: mode prove
descriptors16: depth 2
descriptors16: timeout 5400
reach16: mode cover
reach16: depth 42
free16: mode prove
free16: depth 2
free16: timeout 600
multiclock off

[engines]
smtbmc bitwuzla

[script]
descriptors4: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=4 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
bounded16: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=16 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
reach16: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=16 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
free16: read_slang -U SYNTHESIS -DFORMAL --top free_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_qm_free.sv free_formal_tb.sv
descriptors16: read_slang -U SYNTHESIS -DFORMAL -G ProofDescriptors=16 --top qm_formal_tb tu_pkg.sv tu_macro_pkg.sv formal_rams.sv tu_init_sweep.sv tu_qm_free.sv tu_qm.sv qm_formal_tb.sv
~free16: prep -top qm_formal_tb
free16: prep -top free_formal_tb
reach16: chformal -assert -remove
memory_map
opt -fast

[files]
rtl/tu_pkg.sv
rtl/tu_macro_pkg.sv
dv/formal/qm/formal_rams.sv
rtl/tu_init_sweep.sv
rtl/tu_qm_free.sv
rtl/tu_qm.sv
dv/formal/qm/qm_formal_tb.sv
dv/formal/qm/free_formal_tb.sv
