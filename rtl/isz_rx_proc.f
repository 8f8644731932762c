isz_pkg.sv
isz_rue_pkg.sv
isz_loss_pkg.sv
isz_rx_pkg.sv
common/isz_fifo.sv
common/isz_fifo_ram.sv
common/isz_ram_1r1w.sv
isz_rx_advance.sv
isz_rx_fu_queue.sv
isz_rx_intake.sv
isz_rx_recv.sv
isz_rx_ack.sv
isz_rx_proc.sv
