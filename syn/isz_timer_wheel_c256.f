-F ../rtl/isz_timer_wheel.f
isz_timer_wheel_c256.sv
