[tasks]
sets4

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
sets4: read_slang -D FORMAL -D SYNTHESIS -G SETS=4 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_l1_tags.sv rvm_l1_tags_formal.sv --top rvm_l1_tags_formal
prep -top rvm_l1_tags_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_pkg.sv
rtl/rvm_sram_pkg.sv
rtl/rvm_sram_fault.sv
rtl/rvm_sram_1r1w.sv
rtl/rvm_l1_tags.sv
dv/formal/rvm_l1_tags_formal.sv
