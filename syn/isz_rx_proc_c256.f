-F ../rtl/isz_rx_proc.f
isz_rx_proc_c256.sv
