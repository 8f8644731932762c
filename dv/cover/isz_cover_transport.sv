// Transport cover points

// Only a few fields of the headers, contexts and counter events are sampled
// verilator lint_off UNUSEDSIGNAL
module isz_cover_transport (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     tx_taken,
    input logic                                     tx_last,
    input isz_pkg::hdr_data_t                       tx_header,
    input logic                                     dlv_taken,
    input isz_pkg::op_e                             dlv_op,
    input logic                                     dlv_retry,
    input logic                                     cpl_taken,
    input isz_pkg::op_e                             cpl_op,
    input isz_pkg::status_e                         cpl_status,
    input logic                                     fire_taken,
    input isz_pkg::timer_kind_e                     fire_kind,
    input logic                  [3:0]              errq_valid,
    input isz_pkg::errq_entry_t  [3:0]              errq,
    input isz_pkg::cnt_evt_t                        cnt,
    input logic                                     cfg_grant,
    input isz_pkg::ctx_t                            cfg_grant_ctx,
    input logic                                     teardown_taken,
    input logic                                     tx_grant,
    input isz_pkg::conn_t                           tx_grant_conn,
    input isz_pkg::ctx_t                            tx_grant_ctx,
    input logic                                     rx_release,
    input isz_pkg::ctx_t                            rx_release_ctx
);
  // verilator lint_on UNUSEDSIGNAL

  import isz_pkg::*;

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Find the first beat of each transmitted packet
  logic tx_first;

  always @(posedge clk) begin
    if (!rst_n) tx_first <= 1'b1;
    else if (tx_taken) tx_first <= tx_last;
  end

  logic      header_taken;
  pkt_type_e header_type;

  assign header_taken = tx_taken && tx_first;
  assign header_type  = tx_header.ptype;

  // Collect error-queue codes of the cycle
  logic retry_limit_entry;
  logic resync_failed_entry;
  logic reclaimed_entry;

  always_comb begin
    retry_limit_entry   = 1'b0;
    resync_failed_entry = 1'b0;
    reclaimed_entry     = 1'b0;
    for (int source = 0; source < 4; source++) begin
      if (errq_valid[source] && errq[source].code == EQ_RETRY_LIMIT) retry_limit_entry = 1'b1;
      if (errq_valid[source] && errq[source].code == EQ_RESYNC_FAILED) resync_failed_entry = 1'b1;
      if (errq_valid[source] && errq[source].code == EQ_RECLAIMED) reclaimed_entry = 1'b1;
    end
  end

  // Note whether the connection of the last command grant had a timer armed
  logic command_armed;

  always @(posedge clk) begin
    if (!rst_n) command_armed <= 1'b0;
    else if (cfg_grant)
      command_armed <= cfg_grant_ctx.ctl.state == CONN_ACTIVE &&
          (cfg_grant_ctx.snd.retx_timer_armed || cfg_grant_ctx.rcv.ack_timer_armed);
  end

  // Track the last connection whose transmit grant showed a full request window
  psn_t  request_flight;
  logic  request_full;
  logic  full_seen;
  conn_t full_conn;

  assign request_flight = tx_grant_ctx.snd.next_req_psn - tx_grant_ctx.peer.req_base;
  assign request_full   = request_flight == psn_t'(REQ_WIN);

  always @(posedge clk) begin
    if (!rst_n) begin
      full_seen <= 1'b0;
      full_conn <= '0;
    end else if (tx_grant && request_full) begin
      full_seen <= 1'b1;
      full_conn <= tx_grant_conn;
    end else if (tx_grant && tx_grant_conn == full_conn) begin
      full_seen <= 1'b0;
    end
  end

  // RNR and completion in error
  cover_rnr_nack_push : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_NACK && tx_header.nack_kind == NK_RNR);
  cover_rnr_retry_push : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_PUSH && tx_header.retry);
  cover_rnr_redeliver_pull : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    dlv_taken && dlv_op == OP_PULL && dlv_retry);
  cover_cie_push : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cpl_taken && cpl_op == OP_PUSH && cpl_status == ST_CIE);
  cover_cie_pull : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cpl_taken && cpl_op == OP_PULL && cpl_status == ST_CIE);

  // Retransmit and resync limits
  cover_retransmit_limit : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    retry_limit_entry);
  cover_resync_limit_error : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync_failed_entry);

  // Acknowledgements and NACKs
  cover_ack_timer_fire : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire_taken && fire_kind == TK_ACK);
  cover_eack_sent : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_EACK);
  cover_nack_query_sent : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_NACK_QUERY);
  cover_none_pending_nack : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_NACK && tx_header.nack_kind == NK_NONE_PENDING);
  cover_order_wait_nack : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && header_type == PT_NACK && tx_header.nack_kind == NK_ORDER_WAIT);

  // Reclaim and teardown
  cover_reclaim_timer_fire : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire_taken && fire_kind == TK_RECLAIM);
  cover_reclaim_fired : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    reclaimed_entry);
  cover_teardown_armed : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    teardown_taken && command_armed);
  cover_torn_down_completion : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cpl_taken && cpl_status == ST_TORN_DOWN);
  cover_stale_timer : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cnt[CNT_STALE_TIMER]);

  // Rate results, windows and delivery order
  cover_stale_rate : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cnt[CNT_STALE_RATE]);
  cover_request_full_data : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    header_taken && (header_type == PT_PUSH || header_type == PT_PULL_DATA) && full_seen &&
    tx_header.src_conn == WIRE_CONN_W'(full_conn));
  cover_held_list_used : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rx_release && rx_release_ctx.rcv.held.valid);

endmodule
