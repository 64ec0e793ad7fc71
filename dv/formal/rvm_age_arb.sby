[tasks]
n4
n3

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
n4: read_slang -D FORMAL -D SYNTHESIS -G N=4 rvm_age_arb.sv rvm_age_arb_formal.sv --top rvm_age_arb_formal
n3: read_slang -D FORMAL -D SYNTHESIS -G N=3 rvm_age_arb.sv rvm_age_arb_formal.sv --top rvm_age_arb_formal
prep -top rvm_age_arb_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_age_arb.sv
dv/formal/rvm_age_arb_formal.sv
