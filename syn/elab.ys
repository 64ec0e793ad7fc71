# the two-SM configuration elaborates every module of the design; the shared-memory bank
# planner unrolls bank, lane and word loops past slang's default limit of 4,000 iterations
read_slang -DSYNTHESIS --unroll-limit 100000 -f rtl/rvm_mss.f syn/rvm_mss_small.sv --top rvm_mss_small
hierarchy -check
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
