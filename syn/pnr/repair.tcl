# Hold repair at the slow corner must bridge the gap between the slow and the fast clock tree on
# every path from an input, which takes more buffers than the resizer's cap of a fifth of the
# instances. The register-file macros need 50 ps of hold on their write data, and a block that is
# mostly such macros needs several buffers per data pin (rvm_l1_hold_block: 8,187 plain buffers
# at the instance count, with hold still 6 ps short of the margin), so the cap is the instance
# count, the most that repair_timing accepts. The flow's helper passes extra arguments on to
# repair_timing.
#
# The platform marks the library's hold buffers (HB1xp67 to HB4xp67) as not to be used, together
# with every other cell of less than unit drive. They are released for the repair alone, so that
# hold is fixed with about 35 ps a cell at the fast corner instead of the 14 ps of the smallest
# plain buffer, and the crowd of buffers at the macros' write-data pins shrinks to about a third.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  set hold_buffers [get_lib_cells */HB*xp67_ASAP7_75t_R]
  unset_dont_use $hold_buffers
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
  set_dont_use $hold_buffers
}
