../rtl/isz_pkg.sv
../rtl/common/isz_fifo.sv
../rtl/common/isz_ram_1r1w.sv
../rtl/common/isz_freelist.sv
../rtl/common/isz_rr_arb.sv
../rtl/isz_pool.sv
../rtl/isz_pool_tag.sv
isz_ttt_pool_c256.sv
