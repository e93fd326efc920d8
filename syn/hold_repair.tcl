# Sourced by ORFS before clock tree synthesis and global routing.
#
# Let hold repair add buffers up to 60% of the instances instead of the
# resizer's default 20%. A unit's inputs keep their 125 ps minimum delay
# against the ideal clock while the clock tree of a large unit reaches its
# flops and macros later than that, so every short path from an input needs
# delay, and a wide unit such as the FTQ runs out of the default budget.
rename repair_timing_helper lth_repair_timing_default
proc repair_timing_helper { args } {
  lth_repair_timing_default {*}$args -max_buffer_percent 60
}
