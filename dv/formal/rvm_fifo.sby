[tasks]
depth4
depth3

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 rvm_fifo.sv rvm_fifo_formal.sv --top rvm_fifo_formal
depth3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 rvm_fifo.sv rvm_fifo_formal.sv --top rvm_fifo_formal
prep -top rvm_fifo_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_fifo.sv
dv/formal/rvm_fifo_formal.sv
