# times in picoseconds, as the ASAP7 libraries give them
set period 2778

create_clock -name clk -period $period [get_ports clk]

# Setup keeps 50 ps for the period jitter of the clock source, 30 ps for the skew between the
# trees of two blocks, which the port timing below leaves out, and 20 ps for the difference
# between the router's parasitics and sign-off extraction. Hold keeps the same 30 ps of skew
# between blocks, because the fast corner is where a short path from a neighbour's flop fails.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

# A neighbouring unit's flops hang on the same clock tree as this block's. The ports are timed
# against the clock arrival at one flop of this block, so the port timing follows the tree at each
# corner: ideal before the tree is built, propagated per corner after it.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference $pin
    break
  }
}
# A block without flops (rvm_l2_decide) has no tree, so its ports take the ideal clock.
set reference_pin {}
if { $reference ne "" } {
  set reference_pin [list -reference_pin $reference]
} elseif { [llength [all_registers]] > 0 } {
  error "no flop to take the port clock from"
}

# Every other port faces a neighbouring unit. Each side takes a quarter of the period at most, so a
# path from port to port keeps half of it. At least, a neighbour's flop drives a port with no logic
# after it, and a receiving flop needs 20 ps of hold.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$period * 0.25}] -clock clk {*}$reference_pin $inputs
set_input_delay -min 0 -clock clk {*}$reference_pin $inputs
set_output_delay -max [expr {$period * 0.25}] -clock clk {*}$reference_pin [all_outputs]
set_output_delay -min -20 -clock clk {*}$reference_pin [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
