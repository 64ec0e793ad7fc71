read_slang -DSYNTHESIS -f rtl/rvm_mss.f syn/rvm_mss_small.sv --top rvm_mss --top rvm_mss_small
hierarchy -check
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
