isz_pkg.sv
isz_rue_pkg.sv
common/isz_fifo.sv
common/isz_ram_1r1w.sv
common/isz_fifo_ram.sv
common/isz_rr_arb.sv
isz_errq.sv
isz_regs_axil.sv
isz_regs.sv
