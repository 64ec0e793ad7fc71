[tasks]
early_set

[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
# rvm_l2_atomic does not feed the set compares, so it is read as a black box and its outputs are
# left free
early_set: read_slang -D FORMAL -D SYNTHESIS -G SETS=4 -G WAYS=4 -G SLOTS=4 --blackboxed-module rvm_l2_atomic rvm_pkg.sv rvm_l2_pkg.sv rvm_l2_atomic_fp_pkg.sv rvm_l2_atomic.sv rvm_l2_atomic_fadd.sv rvm_fifo.sv rvm_l2_amo_path.sv rvm_l2_amo_path_formal.sv --top rvm_l2_amo_path_formal
hierarchy -top rvm_l2_amo_path_formal
cutpoint -blackbox
prep -top rvm_l2_amo_path_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_pkg.sv
rtl/rvm_l2_pkg.sv
rtl/rvm_l2_atomic_fp_pkg.sv
rtl/rvm_l2_atomic.sv
rtl/rvm_l2_atomic_fadd.sv
rtl/rvm_fifo.sv
rtl/rvm_l2_amo_path.sv
dv/formal/rvm_l2_amo_path_formal.sv
