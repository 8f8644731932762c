isz_pkg.sv
isz_rue_pkg.sv
common/isz_fifo.sv
common/isz_ram_1r1w.sv
isz_rate_port.sv
