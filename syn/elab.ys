# Every unit that rvm_mss instantiates is elaborated once at its default parameters, which are
# those of the product configuration (default CFG, 16 SMs, 16 slices, 8 ports). rvm_mss itself
# is elaborated through the two-SM wrapper: flattened at full size it takes more than 6 GB in
# proc because slang makes a separate copy of every one of the 16 L1s and slices.
# The ASAP7 macro models are black boxes, as the macros are in synthesis.
# The coalescer's store-byte select runs a lane loop for each of the 128 line bytes in one
# process, about 9,000 iterations, past slang's default unroll limit of 4,000.
read_slang -DSYNTHESIS --unroll-limit 20000 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 -f rtl/rvm_mss.f --top rvm_l1 --top rvm_xbar --top rvm_l2_slice --top rvm_mem_port --top rvm_maint --top rvm_err_log --top rvm_csr
hierarchy -check
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

design -reset
read_slang -DSYNTHESIS --unroll-limit 20000 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 -f rtl/rvm_mss.f syn/rvm_mss_small.sv --top rvm_mss_small
hierarchy -check -top rvm_mss_small
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
