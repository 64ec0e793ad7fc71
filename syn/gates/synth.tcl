yosys -import

set top $::env(GATES_TOP)
set wrapper $::env(GATES_WRAPPER)
set out $::env(GATES_NETLIST)
set libs [regexp -all -inline {\S+} $::env(GATES_CELL_LIBS)]
set dff_lib $::env(GATES_DFF_LIB)

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set liberty {}
foreach lib $libs {
  lappend liberty -liberty $lib
}

read_slang -DSYNTHESIS --unroll-limit 100000 -f rtl/rvm_mss.f $wrapper --top $top
hierarchy -check -top $top

# cell ports come from the liberty files, so that check sees their directions
foreach lib [concat $libs $dff_lib] {
  read_liberty -lib -overwrite $lib
}

# flattened as the layout flow does by default, so the wrapper is the only module written
synth -flatten -top $top
dfflibmap {*}$dont_use -liberty $dff_lib
abc {*}$dont_use {*}$liberty
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

check -assert
select -assert-none t:\$*
tee -q -o [file rootname $out].stat stat {*}$liberty
write_verilog -noattr -noexpr -nohex -nodec $out
