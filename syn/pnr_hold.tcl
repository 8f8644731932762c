# Hold repair limit

# Raise the buffer limit of repair_timing from 20 to 100 % of the cells. A block that
# takes its inputs straight into flops and RAMs needs several hold buffers on each,
# because the inputs arrive 150 ps after the clock edge and the tree delays the clock
# by about 150 to 250 ps at the slow corner.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock -max_buffer_percent 100 {*}$args
}

# Give the detailed placement of the clock-tree and global-route steps the same reach as
# the placement step, because hold repair stacks buffers near the flops it delays. The
# flow erases DETAIL_PLACEMENT_ARGS outside the placement step, so read PLACE_REACH.
if {[info commands detailed_placement_stock] eq ""} {
  rename detailed_placement detailed_placement_stock
  proc detailed_placement { args } {
    detailed_placement_stock -max_displacement $::env(PLACE_REACH) {*}$args
  }
}
