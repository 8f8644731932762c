isz_pkg.sv
isz_txn_pkg.sv
common/isz_fifo.sv
common/isz_ram_1r1w.sv
common/isz_fifo_ram.sv
common/isz_skid.sv
common/isz_rr_arb.sv
isz_txn_queue.sv
isz_txn_request.sv
isz_txn_answer.sv
isz_txn_held.sv
isz_txn_rnr.sv
isz_txn_complete.sv
isz_txn_reclaim.sv
isz_txn.sv
