-F ../rtl/isz_txn.f
isz_txn_c256.sv
