set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set period $::env(SYNTH_PERIOD)

# the cell libraries come first so that times are read in picoseconds
foreach lib [concat $::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit

create_clock -name clk -period $period [get_ports clk]

# a tenth of the period stands for wires and clock skew, which are not built before placement
set_clock_uncertainty -setup [expr {$period / 10.0}] [get_clocks clk]

# a quarter period on each side of a unit, so a path from port to port gets half a cycle
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay [expr {$period / 4.0}] -clock clk $data_inputs
set_output_delay [expr {$period / 4.0}] -clock clk [all_outputs]
set_load 2.0 [all_outputs]

# the reset tree is built in placement, so only data paths are timed here
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1 > $out/worst_path.rpt
report_worst_slack -max -digits 1 > $out/worst_slack.rpt
report_tns -digits 1 > $out/tns.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 1 > $out/endpoints.rpt

# the fp32 forwarding loop, from the adder base register back to itself
if {$unit eq "rvm_l2_atomic"} {
  set loop [get_cells {u_fadd.a*}]
  report_checks -from $loop -to $loop -digits 1 > $out/fp32_loop.rpt
}
