../rtl/isz_pkg.sv
../rtl/isz_timer_wheel_order.sv
