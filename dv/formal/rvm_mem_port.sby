[tasks]
read_id prove pdr
read_budget prove induction
read_route prove induction
write_burst prove induction
write_data prove pdr
write_id bmc
write_response bmc

[options]
prove: mode prove
bmc: mode bmc
induction: depth 8
write_id: depth 13
write_response: depth 14
timeout 540

[engines]
pdr: abc pdr
induction: smtbmc yices
bmc: abc bmc3

[script]
read_id: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=1 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
read_budget: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=7 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
read_route: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=2 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
write_burst: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=3 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
write_data: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=5 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
write_id: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=4 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
write_response: read_slang -D FORMAL -D SYNTHESIS -G RD_IDS=4 -G RD_SECTORS=6 -G CHECK=6 rvm_pkg.sv rvm_fifo.sv rvm_mem_port.sv rvm_mem_port_formal.sv --top rvm_mem_port_formal
prep -top rvm_mem_port_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_pkg.sv
rtl/rvm_fifo.sv
rtl/rvm_mem_port.sv
dv/formal/rvm_mem_port_formal.sv
