-F ../rtl/isz_regs.f
isz_regs_c256.sv
