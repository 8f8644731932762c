isz_pkg.sv
common/isz_fifo.sv
common/isz_rr_arb.sv
common/isz_ram_1r1w.sv
common/isz_ram_sp.sv
isz_ctx_lru.sv
isz_ctx_line_ram.sv
isz_ctx_bank.sv
isz_ctx_port.sv
isz_ctx_slice.sv
isz_ctx_store.sv
