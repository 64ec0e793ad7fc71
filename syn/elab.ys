# the product configuration, rvm_mss with its default CFG, one module per parameter set
# the coalescer's store-byte select runs a lane loop for each of 128 line bytes in one process,
# about 9,000 iterations against slang's default limit of 4,000
read_slang -DSYNTHESIS --keep-hierarchy --unroll-limit 20000 -f rtl/rvm_mss.f --top rvm_mss
hierarchy -check -top rvm_mss
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# the two-SM wrapper, whose one memory port and 2x2 crossbar take other parameters
design -reset
read_slang -DSYNTHESIS --keep-hierarchy --unroll-limit 20000 -f rtl/rvm_mss.f syn/rvm_mss_small.sv --top rvm_mss_small
hierarchy -check -top rvm_mss_small
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
