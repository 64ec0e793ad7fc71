# Run through the flow's run target, so the flow's variables and liberty corners are in place.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [get_clocks clk]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(REPORTS_DIR)/6_block.rpt w]

# cells and area without fill, tap and decap cells
set physical_only [find_physical_only_masters]
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $out "cells $cells"
puts $out "flops [llength [all_registers -edge_triggered]]"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]

# A signal net with two or more pins counts as routed only when it has wires.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "routed_nets $routed"
puts $out "unrouted_nets $unrouted"

# ports without delays, end points without a clock, loops
set check_setup_rpt $::env(REPORTS_DIR)/6_check_setup.rpt
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -loops > $check_setup_rpt]
set file [open $check_setup_rpt]
set untimed [llength [regexp -all -inline -line {^\s+\S.*$} [read $file]]]
close $file
if { !$clean && $untimed == 0 } {
  set untimed 1
}
puts $out "untimed_ports $untimed"

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$delay]
    puts $out [format "%s_%s_slack %.1f" $corner $check $slack]
    set tns [sta::total_negative_slack -corner $corner -$delay]
    puts $out [format "%s_%s_tns %.1f" $corner $check $tns]
  }
  report_clock_latency -scenes $corner -clocks clk -digits 1 > $::env(REPORTS_DIR)/6_${corner}_latency.rpt
  report_checks -corner $corner -path_delay max -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_${corner}_setup.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_${corner}_hold.rpt
}
close $out
