-F ../rtl/isz_ctx_store.f
isz_ctx_store_c256.sv
