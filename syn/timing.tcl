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
set uncertainty [expr {$period / 10.0}]
set_clock_uncertainty -setup $uncertainty [get_clocks clk]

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

# Port slacks for the connections between units: the worst slack of every data port bit, and every
# path from an input straight to an output, because such a path joins two connections into one.
set ports_out [open $out/ports.rpt w]
puts $ports_out "clock $period $uncertainty"
foreach port [concat $data_inputs [all_outputs]] {
  set net [get_nets -quiet [get_full_name $port]]
  set pins [get_pins -quiet -of_objects $net]
  set constant [expr {[llength $net] == 1 && [llength [get_ports -quiet -of_objects $net]] < 2}]
  foreach pin $pins {
    if { ![string match "TIE*" [get_property [get_cells -of_objects $pin] ref_name]] } {
      set constant 0
    }
  }
  # An input bit that reaches only the pin of a submodule that does not use it has a net with a
  # pin, but no path, and STA then gives it the input delay as a negative slack.
  set slack [get_property $port slack_max]
  if { !$constant && [get_property $port direction] eq "input" && $slack <= -$period / 4.0
       && [llength [find_timing_paths -from $port -unconstrained -group_path_count 1]] == 0 } {
    set constant 1
  }
  if { $constant } {
    # a port bit that no cell or other port uses, or that a tie cell drives, has no path
    puts $ports_out "unused [get_full_name $port]"
  } else {
    puts $ports_out "[get_property $port direction] [get_full_name $port] $slack"
  }
}
set input_buses {}
foreach port $data_inputs {
  dict lappend input_buses [lindex [split [get_full_name $port] {[}] 0] $port
}
dict for {bus bits} $input_buses {
  foreach path_end [find_timing_paths -from $bits -to [all_outputs] -group_path_count 1000000 \
                      -endpoint_path_count 1] {
    set end [get_full_name [get_property $path_end endpoint]]
    puts $ports_out "through $bus $end [get_property $path_end slack]"
  }
}
close $ports_out

# the fp32 forwarding loop, from the adder base register back to itself
if {$unit eq "rvm_l2_atomic"} {
  set loop [get_cells {u_fadd.a*}]
  report_checks -from $loop -to $loop -digits 1 > $out/fp32_loop.rpt
}
