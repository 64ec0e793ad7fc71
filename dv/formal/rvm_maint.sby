[tasks]
sequence

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS rvm_pkg.sv rvm_maint.sv rvm_maint_formal.sv --top rvm_maint_formal
prep -top rvm_maint_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_pkg.sv
rtl/rvm_maint.sv
dv/formal/rvm_maint_formal.sv
