// Receive cover points

module isz_cover_rx (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       go,
    input isz_pkg::pkt_type_e         ptype,
    input logic                       below,
    input logic                       over,
    input logic                       received,
    input logic                       pull_resync,
    input isz_pkg::ttt_state_e        entry_before,
    input logic                       entry_write,
    input isz_pkg::ttt_state_e        entry_after,
    input logic                       entry_free,
    input logic                       itt_write,
    // Only the resync, duplicate and drop events are sampled
    // verilator lint_off UNUSEDSIGNAL
    input isz_pkg::cnt_evt_t          cnt
    // verilator lint_on UNUSEDSIGNAL
);

  import isz_pkg::*;

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic resync;
  logic fresh;

  assign resync = go && ptype == PT_RESYNC && cnt[CNT_RESYNC_RECEIVED];
  assign fresh  = !below && !over && !received && !pull_resync;

  // Resync at the target, one point for each state of the PSN
  cover_resync_duplicate : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && cnt[CNT_RX_DUPLICATE]);
  cover_resync_not_received : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && fresh && !cnt[CNT_RX_DROP_ORDER] && !cnt[CNT_RX_DROP_NO_TTT]);
  cover_resync_closed : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && entry_write && entry_before == TTT_WITH_ULP && entry_after == TTT_CLOSED);
  cover_resync_nacked : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && entry_free && entry_before == TTT_NACKED);
  cover_resync_rnr_pull : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && entry_write && entry_before == TTT_RNR_WAIT && entry_after == TTT_CLOSED);
  cover_resync_pull_data : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resync && pull_resync && itt_write);

endmodule
