yosys -import

set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set libs [split $::env(SYNTH_CELL_LIBS)]
set dff_lib $::env(SYNTH_DFF_LIB)
set macro_libs [split $::env(SYNTH_MACRO_LIBS)]
set period $::env(SYNTH_PERIOD)

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set liberty {}
foreach lib $libs {
  lappend liberty -liberty $lib
}
set stat_liberty $liberty
foreach lib $macro_libs {
  lappend stat_liberty -liberty $lib
}

# the shared-memory bank planner unrolls past slang's default loop limit
read_slang -DSYNTHESIS --unroll-limit 100000 -f rtl/rvm_mss.f --top $unit

# the macros become black boxes and every library cell gets its port directions
foreach lib $macro_libs {
  read_liberty -lib -overwrite $lib
}
foreach lib $libs {
  read_liberty -lib $lib
}
hierarchy -check -top $unit

synth -top $unit -noabc
opt -purge

dfflibmap {*}$dont_use -liberty $dff_lib
# the stock script stops after mapping, this one also buffers high fanout and resizes gates
set script "+strash;&get,-n;&fraig,-x;&put;scorr;dc2;strash;&get,-n;&dch,-f;&nf,-D,$period;&put;"
append script "buffer,-p;upsize,-D,$period;dnsize,-D,$period"
abc -script $script -D $period {*}$dont_use {*}$liberty
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets -ports
opt_clean -purge

check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*

tee -q -o $out/stat.json stat -json -top $unit {*}$stat_liberty
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
