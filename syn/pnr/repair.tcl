# Hold repair at the slow corner must bridge the gap between the slow and the fast clock tree on
# every path from an input, which takes more buffers than the resizer's cap of a fifth of the
# instances. The register-file macros need 50 ps of hold on their write data, and a block that is
# mostly such macros (rvm_l1_hold_block: 4,913 buffers were not enough) needs several buffers per
# data pin, so the cap is the instance count, the most that repair_timing accepts. The flow's
# helper passes extra arguments on to repair_timing.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
