-F ../rtl/isz_tx_sched.f
isz_tx_sched_c256.sv
