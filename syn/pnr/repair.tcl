# Hold repair at the slow corner must bridge the gap between the slow and the fast clock tree on
# every path from an input, which takes more buffers than the resizer's cap of a fifth of the
# instances. The flow's helper passes extra arguments on to repair_timing.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 60
}
