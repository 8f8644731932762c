isz_pkg.sv
isz_loss_pkg.sv
common/isz_fifo.sv
common/isz_ram_1r1w.sv
isz_loss_judge.sv
isz_loss.sv
