# Hold repair limit

# Raise the buffer limit of repair_timing from 20 to 100 % of the cells. A block that
# takes its inputs straight into flops and RAMs needs several hold buffers on each,
# because the inputs arrive 150 ps after the clock edge and the tree delays the clock
# by about 150 to 250 ps at the slow corner.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock -max_buffer_percent 100 {*}$args
}
