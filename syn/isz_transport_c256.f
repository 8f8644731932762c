-F ../rtl/isz_transport.f
isz_transport_c256.sv
