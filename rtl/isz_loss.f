isz_pkg.sv
isz_loss_pkg.sv
common/isz_fifo.sv
isz_loss_judge.sv
isz_loss.sv
