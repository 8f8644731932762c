-F ../rtl/isz_loss.f
isz_loss_c256.sv
