isz_pkg.sv
isz_rue_pkg.sv
isz_loss_pkg.sv
isz_rx_pkg.sv
isz_tx_pkg.sv
isz_txn_pkg.sv
common/isz_rst_sync.sv
common/isz_fifo.sv
common/isz_skid.sv
common/isz_ram_sp.sv
common/isz_ram_1r1w.sv
common/isz_fifo_ram.sv
common/isz_freelist.sv
common/isz_rr_arb.sv
isz_ctx_lru.sv
isz_ctx_line_ram.sv
isz_ctx_bank.sv
isz_ctx_port.sv
isz_ctx_slice.sv
isz_ctx_store.sv
isz_txn_queue.sv
isz_txn_request.sv
isz_txn_answer.sv
isz_txn_held.sv
isz_txn_rnr.sv
isz_txn_complete.sv
isz_txn_reclaim.sv
isz_txn.sv
isz_rx_advance.sv
isz_rx_fu_queue.sv
isz_rx_intake.sv
isz_rx_recv.sv
isz_rx_ack.sv
isz_rx_proc.sv
isz_loss_judge.sv
isz_loss.sv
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
isz_timer_wheel_store.sv
isz_timer_wheel_update.sv
isz_timer_wheel_cascade.sv
isz_timer_wheel_fire.sv
isz_timer_wheel.sv
isz_timer_wheel_order.sv
isz_rue_recip_rom.sv
isz_rue_div.sv
isz_rue.sv
isz_pool.sv
isz_pool_tag.sv
isz_errq.sv
isz_regs_axil.sv
isz_regs.sv
isz_rate_port.sv
isz_transport.sv
