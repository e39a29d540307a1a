[tasks]
depth1
depth3
depth4

[options]
mode prove
timeout 300
depth 4
multiclock off

[engines]
smtbmc yices

[script]
depth1: read_slang -U SYNTHESIS -DFORMAL -G Depth=1 --top fifo_formal_tb tu_fifo.sv fifo_formal_tb.sv
depth3: read_slang -U SYNTHESIS -DFORMAL -G Depth=3 --top fifo_formal_tb tu_fifo.sv fifo_formal_tb.sv
depth4: read_slang -U SYNTHESIS -DFORMAL -G Depth=4 --top fifo_formal_tb tu_fifo.sv fifo_formal_tb.sv
prep -top fifo_formal_tb

[files]
rtl/tu_fifo.sv
dv/formal/fifo/fifo_formal_tb.sv
