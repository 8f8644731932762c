isz_cover_transport.sv
isz_cover_rx.sv
isz_cover_loss.sv
isz_cover_slice.sv
isz_cover_sched.sv
isz_cover_calendar.sv
isz_cover_cascade.sv
isz_cover_bind.sv
