yosys -import

set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set libs [split $::env(SYNTH_CELL_LIBS)]
set dff_lib $::env(SYNTH_DFF_LIB)
set macro_libs [split $::env(SYNTH_MACRO_LIBS)]
set period $::env(SYNTH_PERIOD)

# abc sees no clock-to-output, setup, port delay or wire, so it aims at about 72% of the period
set target [expr {round($period * 0.72)}]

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

# the macro models stay out of synthesis, or read_slang flattens their arrays into flops
set blackboxes {}
foreach lib $macro_libs {
  lappend blackboxes --blackboxed-module [file rootname [file tail $lib]]
}

# SYNTH_PARAMS sets parameters of the top unit (-G NAME=VALUE), to map a submodule as its parent
# instantiates it
set params {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  set params [split [string trim $::env(SYNTH_PARAMS)]]
}

# The hierarchy is kept, one module per instance, so abc maps each submodule on its own. A
# flattened slice gives abc about 280,000 gates, which it had not mapped after 18 minutes, and
# logic of one submodule can no longer slow a loop in another. The shared-memory bank planner
# unrolls past slang's default loop limit.
read_slang -DSYNTHESIS --best-effort-hierarchy --unroll-limit 100000 {*}$blackboxes \
  -f rtl/rvm_mss.f --top $unit {*}$params

# the macros take their ports and timing from their liberty files
foreach lib $macro_libs {
  read_liberty -lib -overwrite $lib
}
foreach lib $libs {
  read_liberty -lib $lib
}
hierarchy -check -top $unit

# the fp32 adder is mapped with the select that closes its loop, so abc can shorten the two together
flatten */t:rvm_l2_atomic_fadd*
hierarchy -top $unit

# han-carlson carries take fewer levels than the default brent-kung map, which the fp32 loop needs
synth -top $unit -noabc -extra-map +/choices/han-carlson.v
opt -purge

# flops take the names of the nets they drive, so that paths read in register names
yosys rename -wire {t:$_*DFF*}
dfflibmap {*}$dont_use -liberty $dff_lib
# the stock script stops after mapping, this one also buffers high fanout and resizes gates
set script "+strash;&get,-n;&fraig,-x;&put;scorr;dc2;strash;&get,-n;&dch,-f;&nf,-D,$target;&put;"
append script "buffer,-p;upsize,-D,$target;dnsize,-D,$target"
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $script -D $target -constr $out/abc.constr {*}$dont_use {*}$liberty
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets -ports
opt_clean -purge

check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*

tee -q -o $out/stat.json stat -json -top $unit {*}$stat_liberty
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
