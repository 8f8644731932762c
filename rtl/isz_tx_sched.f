isz_pkg.sv
isz_rue_pkg.sv
common/isz_fifo.sv
common/isz_skid.sv
common/isz_ram_1r1w.sv
common/isz_fifo_ram.sv
common/isz_rr_arb.sv
isz_tx_pkg.sv
isz_tx_member.sv
isz_tx_list.sv
isz_tx_lists.sv
isz_tx_calendar.sv
isz_tx_rate_table.sv
isz_tx_response.sv
isz_tx_decide.sv
isz_tx_build.sv
isz_tx_release.sv
isz_tx_out.sv
isz_tx_sched.sv
