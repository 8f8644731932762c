common/isz_rst_sync.sv
common/isz_fifo.sv
common/isz_skid.sv
common/isz_ram_sp.sv
common/isz_ram_1r1w.sv
common/isz_fifo_ram.sv
common/isz_freelist.sv
common/isz_rr_arb.sv
