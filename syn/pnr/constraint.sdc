# times in picoseconds, as the ASAP7 libraries give them
set period 2778

# A neighbouring unit's flops hang on the same clock tree as this block's, so the ports are timed
# against a virtual clock that arrives 50 ps after the clock port, below the fast-corner arrival at
# any flop of a routed block. The real clock carries the same latency until its tree is built.
set io_latency 50
create_clock -name clk -period $period [get_ports clk]
set_clock_latency $io_latency [get_clocks clk]
create_clock -name clk_io -period $period
set_clock_latency -source $io_latency [get_clocks clk_io]

# Every other port faces a neighbouring unit. Each side takes a quarter of the period at most, so a
# path from port to port keeps half of it. At least, a neighbour's flop drives a port with no logic
# after it, and a receiving flop needs 20 ps of hold.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$period * 0.25}] -clock clk_io $inputs
set_input_delay -min 0 -clock clk_io $inputs
set_output_delay -max [expr {$period * 0.25}] -clock clk_io [all_outputs]
set_output_delay -min -20 -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
