// Cover point binds

bind isz_transport isz_cover_transport u_cover (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .tx_taken      (tx_tvalid && tx_tready),
    .tx_last       (tx_tlast),
    .tx_header     (tx_tdata),
    .dlv_taken     (dlv_valid && dlv_ready),
    .dlv_op        (dlv.op),
    .dlv_retry     (dlv.retry),
    .cpl_taken     (cpl_valid && cpl_ready),
    .cpl_op        (cpl.op),
    .cpl_status    (cpl.status),
    .fire_taken    (fire_valid && fire_ready),
    .fire_kind     (fire_kind),
    .errq_valid    (errq_valid),
    .errq          (errq),
    .cnt           (cnt),
    .cfg_grant     (gnt_valid[isz_pkg::PORT_CFG]),
    .cfg_grant_ctx (gnt_ctx[isz_pkg::PORT_CFG]),
    .teardown_taken(teardown_valid && teardown_ready),
    .tx_grant      (gnt_valid[isz_pkg::PORT_TX]),
    .tx_grant_conn (gnt_conn[isz_pkg::PORT_TX]),
    .tx_grant_ctx  (gnt_ctx[isz_pkg::PORT_TX]),
    .rx_release    (rel_valid[isz_pkg::PORT_RX] && rel_mask[isz_pkg::PORT_RX][isz_pkg::SEG_RCV]),
    .rx_release_ctx(rel_ctx[isz_pkg::PORT_RX])
);

bind isz_rx_proc isz_cover_rx u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .go          (c_go),
    .ptype       (c_evt.ptype),
    .below       (c_cls.below),
    .over        (c_cls.over),
    .received    (c_cls.received),
    .pull_resync (c_cls.pull_resync),
    .entry_before(ttt_rsp.dyn.state),
    .entry_write (c_act.ttt_entry.valid),
    .entry_after (c_act.ttt_entry.data.dyn.state),
    .entry_free  (c_act.ttt_free),
    .itt_write   (c_act.itt_entry.valid),
    .cnt         (c_act.cnt)
);

bind isz_loss isz_cover_loss u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .lost      (decide && lost),
    .req_window(desc_rsp_rdata.st.req_window),
    .psn       (desc_rsp_rdata.st.psn),
    .rcv_base  (work.peer.rcv_base),
    .req_base  (work.peer.req_base)
);

bind isz_ctx_slice isz_cover_slice u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .admit_waiting(|admit_valid),
    .admit_taken  (|admit_take),
    .line_free    (|evictable),
    .writeback    (writeback_go)
);

bind isz_tx_lists isz_cover_sched u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .pool_wait_append(pool_data_append || pool_req_append),
    .pool_wait_pop   (pool_data_pop || pool_req_pop)
);

bind isz_tx_rate_table isz_cover_calendar u_cover_far (
    .clk       (clk),
    .rst_n     (rst_n),
    .insert_far(far_valid)
);

bind isz_timer_wheel_cascade isz_cover_cascade u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .moved(s2_pop)
);
