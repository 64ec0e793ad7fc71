[tasks]
staged4
staged3
direct4

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
staged4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_l1_queue.sv rvm_l1_queue_formal.sv --top rvm_l1_queue_formal
staged3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_l1_queue.sv rvm_l1_queue_formal.sv --top rvm_l1_queue_formal
direct4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 -G STAGED_WRITE=0 rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_l1_queue.sv rvm_l1_queue_formal.sv --top rvm_l1_queue_formal
prep -top rvm_l1_queue_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_sram_pkg.sv
rtl/rvm_sram_fault.sv
rtl/rvm_sram_1r1w.sv
rtl/rvm_l1_queue.sv
dv/formal/rvm_l1_queue_formal.sv
