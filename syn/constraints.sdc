# Block timing at 400 MHz

set clk_period 2500
set io_max_delay 500

# Inputs come from flops of neighbouring units on the same clock tree. The earliest
# input counts their clock-to-output time (50 ps) and the least insertion delay of
# that tree at the BC corner (100 ps), which the clock of the launching flop has too.
set io_in_min_delay 150

# Neighbour's hold time on every output, with no wire or logic after the port
set io_out_hold 50

create_clock -name clk -period $clk_period [get_ports clk]

# Budget every port but the clock
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max_delay $inputs
set_input_delay -clock clk -min $io_in_min_delay $inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]

# A negative minimum output delay makes each output meet the neighbour's hold time
set_output_delay -clock clk -min [expr {-$io_out_hold}] [all_outputs]
