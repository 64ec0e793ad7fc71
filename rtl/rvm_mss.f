rtl/rvm_pkg.sv
rtl/rvm_coalescer.sv
rtl/rvm_csr.sv
rtl/rvm_err_log.sv
rtl/rvm_fifo.sv
rtl/rvm_l1.sv
rtl/rvm_l1_rsp.sv
rtl/rvm_l1_scope.sv
rtl/rvm_l2_atomic.sv
rtl/rvm_l2_slice.sv
rtl/rvm_mem_port.sv
rtl/rvm_mss.sv
rtl/rvm_reset_sync.sv
rtl/rvm_sram_1p.sv
rtl/rvm_sram_1r1w.sv
rtl/rvm_xbar.sv
