[tasks]
rsp_2x4_d2_order prove
rsp_2x4_d2_credit prove
rsp_2x4_d2_bound bmc
req_2x2_d2_order prove
req_2x2_d2_credit prove

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
rsp_2x4_d2_bound: depth 22
timeout 540

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
rsp_2x4_d2_order: read_slang -D FORMAL -D SYNTHESIS -G NUM_IN=2 -G NUM_OUT=4 -G DEPTH=2 -G OUT_CREDITS=0 -G CHECK=1 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_age_arb.sv rvm_xbar_voq.sv rvm_xbar_alloc.sv rvm_xbar_net.sv rvm_xbar_net_formal.sv --top rvm_xbar_net_formal
rsp_2x4_d2_credit: read_slang -D FORMAL -D SYNTHESIS -G NUM_IN=2 -G NUM_OUT=4 -G DEPTH=2 -G OUT_CREDITS=0 -G CHECK=2 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_age_arb.sv rvm_xbar_voq.sv rvm_xbar_alloc.sv rvm_xbar_net.sv rvm_xbar_net_formal.sv --top rvm_xbar_net_formal
rsp_2x4_d2_bound: read_slang -D FORMAL -D SYNTHESIS -G NUM_IN=2 -G NUM_OUT=4 -G DEPTH=2 -G OUT_CREDITS=0 -G CHECK=3 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_age_arb.sv rvm_xbar_voq.sv rvm_xbar_alloc.sv rvm_xbar_net.sv rvm_xbar_net_formal.sv --top rvm_xbar_net_formal
req_2x2_d2_order: read_slang -D FORMAL -D SYNTHESIS -G NUM_IN=2 -G NUM_OUT=2 -G DEPTH=2 -G OUT_CREDITS=2 -G CHECK=1 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_age_arb.sv rvm_xbar_voq.sv rvm_xbar_alloc.sv rvm_xbar_net.sv rvm_xbar_net_formal.sv --top rvm_xbar_net_formal
req_2x2_d2_credit: read_slang -D FORMAL -D SYNTHESIS -G NUM_IN=2 -G NUM_OUT=2 -G DEPTH=2 -G OUT_CREDITS=2 -G CHECK=2 rvm_pkg.sv rvm_sram_pkg.sv rvm_sram_fault.sv rvm_sram_1r1w.sv rvm_age_arb.sv rvm_xbar_voq.sv rvm_xbar_alloc.sv rvm_xbar_net.sv rvm_xbar_net_formal.sv --top rvm_xbar_net_formal
prep -top rvm_xbar_net_formal

[files]
dv/formal/rvm_formal_reset.svh
rtl/rvm_pkg.sv
rtl/rvm_sram_pkg.sv
rtl/rvm_sram_fault.sv
rtl/rvm_sram_1r1w.sv
rtl/rvm_age_arb.sv
rtl/rvm_xbar_voq.sv
rtl/rvm_xbar_alloc.sv
rtl/rvm_xbar_net.sv
dv/formal/rvm_xbar_net_formal.sv
