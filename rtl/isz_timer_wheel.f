isz_pkg.sv
common/isz_fifo.sv
common/isz_skid.sv
common/isz_ram_1r1w.sv
isz_timer_wheel_store.sv
isz_timer_wheel_update.sv
isz_timer_wheel_cascade.sv
isz_timer_wheel_fire.sv
isz_timer_wheel.sv
