// Transmit scheduler

module isz_tx_sched #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    output logic                                             tx_init_done,
    input  isz_pkg::time_t                                   now,
    input  isz_pkg::params_t                                 params,
    input  logic                                             setup_valid,
    input  isz_pkg::conn_t                                   setup_conn,
    input  isz_pkg::gen_t                                    setup_gen,
    input  logic                  [                     3:0] wake_valid,
    output logic                  [                     3:0] wake_ready,
    input  isz_pkg::wake_t        [                     3:0] wake,
    input  logic                                             res_valid,
    // The table keeps only the connection, generation, cwnd and pacing of a result
    // verilator lint_off UNUSEDSIGNAL
    input  isz_rue_pkg::rue_res_t                            res,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                             acq_valid,
    input  logic                                             acq_ready,
    output isz_pkg::conn_t                                   acq_conn,
    input  logic                  [              SLOT_W-1:0] acq_slot,
    input  logic                                             gnt_valid,
    input  isz_pkg::conn_t                                   gnt_conn,
    input  logic                  [              SLOT_W-1:0] gnt_slot,
    input  isz_pkg::ctx_t                                    gnt_ctx,
    output logic                                             rel_valid,
    output isz_pkg::conn_t                                   rel_conn,
    output isz_pkg::seg_mask_t                               rel_mask,
    output isz_pkg::ctx_t                                    rel_ctx,
    input  logic                                             desc_alloc_valid,
    output logic                                             desc_alloc_ready,
    input  isz_pkg::pidx_t                                   desc_alloc_idx,
    input  logic                  [       isz_pkg::POOL_W:0] desc_level,
    output logic                                             desc_req_valid,
    input  logic                                             desc_req_ready,
    output logic                                             desc_req_write,
    output isz_pkg::pidx_t                                   desc_req_idx,
    output logic                  [isz_pkg::DESC_GROUPS-1:0] desc_req_mask,
    output isz_pkg::desc_t                                   desc_req_wdata,
    input  logic                                             desc_rsp_valid,
    input  isz_pkg::desc_t                                   desc_rsp_rdata,
    output logic                                             itt_req_valid,
    input  logic                                             itt_req_ready,
    output logic                                             itt_req_write,
    output isz_pkg::pidx_t                                   itt_req_idx,
    output logic                  [ isz_pkg::ITT_GROUPS-1:0] itt_req_mask,
    output isz_pkg::itt_t                                    itt_req_wdata,
    input  logic                                             itt_rsp_valid,
    input  isz_pkg::itt_t                                    itt_rsp_rdata,
    output logic                                             ttt_req_valid,
    input  logic                                             ttt_req_ready,
    output logic                                             ttt_req_write,
    output isz_pkg::pidx_t                                   ttt_req_idx,
    output logic                  [ isz_pkg::TTT_GROUPS-1:0] ttt_req_mask,
    output isz_pkg::ttt_t                                    ttt_req_wdata,
    input  logic                                             ttt_rsp_valid,
    input  isz_pkg::ttt_t                                    ttt_rsp_rdata,
    input  isz_pkg::order_t                                  order,
    output logic                                             arm_valid,
    input  logic                                             arm_ready,
    output isz_pkg::arm_t                                    arm,
    output logic                                             tx_tvalid,
    input  logic                                             tx_tready,
    output logic                  [                   255:0] tx_tdata,
    output logic                                             tx_tlast,
    output logic                  [                    63:0] tx_tuser,
    input  isz_pkg::nack_end_t    [      isz_pkg::NACK_ENDS-1:0] nack_ends,
    output isz_pkg::cnt_evt_t                                cnt,
    output logic                                             errq_valid,
    output isz_pkg::errq_entry_t                             errq
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam int WAKES = 4;

  // Wake inputs
  logic  [WAKES-1:0] wake_held;
  logic  [WAKES-1:0] wake_take;
  logic  [WAKES-1:0] wake_fifo_ready;
  wake_t [WAKES-1:0] wake_head;

  for (genvar i = 0; i < WAKES; i++) begin : g_wake
    isz_fifo #(
        .T    (wake_t),
        .DEPTH(2)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(wake_valid[i] && init_done),
        .s_ready(wake_fifo_ready[i]),
        .s_data (wake[i]),
        .m_valid(wake_held[i]),
        .m_ready(wake_take[i]),
        .m_data (wake_head[i]),
        // verilator lint_off PINCONNECTEMPTY
        .level  ()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign wake_ready[i] = wake_fifo_ready[i] && init_done;
  end

  // Split wakes by class, rate-table wakes first among data wakes
  logic  [WAKES-1:0] data_request;
  logic  [WAKES-1:0] ack_request;
  logic  [WAKES-1:0] data_grant;
  logic  [WAKES-1:0] ack_grant;
  logic              data_wake_valid;
  logic              data_wake_ready;
  conn_t             data_wake_conn;
  logic              ack_wake_valid;
  logic              ack_wake_ready;
  conn_t             ack_wake_conn;
  logic              rate_wake_valid;
  conn_t             rate_wake_conn;
  logic              data_advance;
  logic              ack_advance;

  always_comb begin
    for (int i = 0; i < WAKES; i++) begin
      data_request[i] = wake_held[i] && !wake_head[i].ack;
      ack_request[i]  = wake_held[i] && wake_head[i].ack;
    end
  end

  isz_rr_arb #(
      .N(WAKES)
  ) u_data_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (data_request),
      .gnt    (data_grant),
      .advance(data_advance)
  );

  isz_rr_arb #(
      .N(WAKES)
  ) u_ack_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ack_request),
      .gnt    (ack_grant),
      .advance(ack_advance)
  );

  always_comb begin
    data_wake_conn = rate_wake_conn;
    ack_wake_conn  = '0;
    for (int i = 0; i < WAKES; i++) begin
      if (!rate_wake_valid && data_grant[i]) data_wake_conn = wake_head[i].conn;
      if (ack_grant[i]) ack_wake_conn = wake_head[i].conn;
    end
  end

  assign data_wake_valid = rate_wake_valid || data_request != '0;
  assign ack_wake_valid  = ack_request != '0;
  assign data_advance    = data_wake_ready && !rate_wake_valid && data_request != '0;
  assign ack_advance     = ack_wake_ready && ack_request != '0;
  assign wake_take       = (data_advance ? data_grant : '0) | (ack_advance ? ack_grant : '0);

  // Convert rate results for the table
  rate_result_t result;

  assign result.conn          = res.conn;
  assign result.rate.valid    = 1'b1;
  assign result.rate.gen      = res.gen;
  assign result.rate.paced    = res.paced;
  assign result.rate.cwnd     = res.cwnd;
  assign result.rate.interval = res.pace;

  // Lists, calendar and rate table
  logic                  lists_init_done;
  logic                  cal_init_done;
  logic                  rate_init_done;
  logic                  event_valid;
  logic                  event_ready;
  conn_t                 event_conn;
  logic                  event_ack;
  logic    [EVENT_W-1:0] event_tag;
  logic                  finish_valid;
  logic                  finish_ready;
  logic                  finish_ack;
  logic    [EVENT_W-1:0] finish_tag;
  finish_e               finish_outcome;
  t1_t                   finish_due;
  gen_t                  finish_gen;
  logic                  insert_valid;
  logic                  insert_ready;
  conn_t                 insert_conn;
  t1_t                   insert_due;
  gen_t                  insert_gen;
  logic                  cal_ready_valid;
  conn_t                 cal_ready_conn;
  logic                  far_tick;

  assign tx_init_done = lists_init_done && cal_init_done && rate_init_done;

  isz_tx_lists #(
      .CFG(CFG)
  ) u_lists (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .lists_init_done(lists_init_done),
      .params         (params),
      .desc_level     (desc_level),
      .data_wake_valid(data_wake_valid),
      .data_wake_ready(data_wake_ready),
      .data_wake_conn (data_wake_conn),
      .ack_wake_valid (ack_wake_valid),
      .ack_wake_ready (ack_wake_ready),
      .ack_wake_conn  (ack_wake_conn),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_conn     (event_conn),
      .event_ack      (event_ack),
      .event_tag      (event_tag),
      .finish_valid   (finish_valid),
      .finish_ready   (finish_ready),
      .finish_ack     (finish_ack),
      .finish_tag     (finish_tag),
      .finish_outcome (finish_outcome),
      .finish_due     (finish_due),
      .finish_gen     (finish_gen),
      .insert_valid   (insert_valid),
      .insert_ready   (insert_ready),
      .insert_conn    (insert_conn),
      .insert_due     (insert_due),
      .insert_gen     (insert_gen),
      .cal_ready_valid(cal_ready_valid),
      .cal_ready_conn (cal_ready_conn)
  );

  isz_tx_calendar #(
      .CFG(CFG)
  ) u_calendar (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cal_init_done(cal_init_done),
      .now          (now),
      .insert_valid (insert_valid),
      .insert_ready (insert_ready),
      .insert_conn  (insert_conn),
      .insert_due   (insert_due),
      .insert_gen   (insert_gen),
      .lift_valid   (setup_valid && init_done),
      .lift_conn    (setup_conn),
      .lift_gen     (setup_gen),
      .ready_valid  (cal_ready_valid),
      .ready_conn   (cal_ready_conn),
      .far_tick     (far_tick)
  );

  logic       rate_read_valid;
  conn_t      rate_read_conn;
  rate_t      rate_read;
  pace_next_t pace_read;
  logic       pace_write_valid;
  conn_t      pace_write_conn;
  pace_next_t pace_write;
  logic       far_valid;
  conn_t      far_conn;
  logic       mark_valid;
  conn_t      mark_conn;
  logic       depart_valid;
  conn_t      depart_conn;
  gen_t       depart_gen;
  t1_t        depart_earliest;
  logic       depart_last;
  logic       depart_alone;
  conn_t      gap_conn;
  depart_t    gap;
  conn_t      hold_conn;
  gen_t       hold_gen;
  logic       hold_found;

  isz_tx_rate_table #(
      .CFG(CFG)
  ) u_rate_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .rate_init_done  (rate_init_done),
      .res_valid       (res_valid && init_done),
      .res             (result),
      .read_valid      (rate_read_valid),
      .read_conn       (rate_read_conn),
      .read_rate       (rate_read),
      .read_pace       (pace_read),
      .pace_write_valid(pace_write_valid),
      .pace_write_conn (pace_write_conn),
      .pace_write      (pace_write),
      .mark_valid      (mark_valid),
      .mark_conn       (mark_conn),
      .depart_valid    (depart_valid),
      .depart_conn     (depart_conn),
      .depart_gen      (depart_gen),
      .depart_earliest (depart_earliest),
      .depart_last     (depart_alone),
      .gap_conn        (gap_conn),
      .gap             (gap),
      .far_valid       (far_valid),
      .far_conn        (far_conn),
      .far_tick        (far_tick),
      .wake_valid      (rate_wake_valid),
      .wake_ready      (data_wake_ready),
      .wake_conn       (rate_wake_conn)
  );

  // Event choice and pool reads
  logic       can_reserve_ack;
  logic       can_reserve_data;
  logic       reserve_valid;
  logic       reserve_ack;
  logic       itt_read_valid;
  logic       itt_read_accept;
  pidx_t      itt_read_idx;
  logic       ttt_read_valid;
  logic       ttt_read_accept;
  pidx_t      ttt_read_idx;
  logic       desc_read_valid;
  logic       desc_read_accept;
  pidx_t      desc_read_idx;
  logic       build_valid;
  logic       build_take;
  build_req_t build_req;
  itt_t       build_rnr;
  itt_t       build_candidate;
  ttt_t       build_ttt;
  desc_t      build_desc;

  isz_tx_decide #(
      .CFG     (CFG),
      .MAX_HELD(MAX_HELD)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .now             (now),
      .params          (params),
      .desc_level      (desc_level),
      .event_valid     (event_valid),
      .event_ready     (event_ready),
      .event_conn      (event_conn),
      .event_ack       (event_ack),
      .event_tag       (event_tag),
      .can_reserve_ack (can_reserve_ack),
      .can_reserve_data(can_reserve_data),
      .reserve_valid   (reserve_valid),
      .reserve_ack     (reserve_ack),
      .acq_valid       (acq_valid),
      .acq_ready       (acq_ready),
      .acq_conn        (acq_conn),
      .acq_slot        (acq_slot),
      .gnt_valid       (gnt_valid),
      .gnt_conn        (gnt_conn),
      .gnt_slot        (gnt_slot),
      .gnt_ctx         (gnt_ctx),
      .rate_read_valid (rate_read_valid),
      .rate_read_conn  (rate_read_conn),
      .rate_read       (rate_read),
      .pace_read       (pace_read),
      .hold_conn       (hold_conn),
      .hold_gen        (hold_gen),
      .hold_found      (hold_found),
      .res_valid       (res_valid && init_done),
      .res             (result),
      .mark_valid      (mark_valid),
      .mark_conn       (mark_conn),
      .itt_read_valid  (itt_read_valid),
      .itt_read_accept (itt_read_accept),
      .itt_read_idx    (itt_read_idx),
      .itt_rsp_valid   (itt_rsp_valid),
      .itt_rsp_rdata   (itt_rsp_rdata),
      .ttt_read_valid  (ttt_read_valid),
      .ttt_read_accept (ttt_read_accept),
      .ttt_read_idx    (ttt_read_idx),
      .ttt_rsp_valid   (ttt_rsp_valid),
      .ttt_rsp_rdata   (ttt_rsp_rdata),
      .desc_read_valid (desc_read_valid),
      .desc_read_accept(desc_read_accept),
      .desc_read_idx   (desc_read_idx),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp_rdata  (desc_rsp_rdata),
      .build_valid     (build_valid),
      .build_take      (build_take),
      .build_req       (build_req),
      .build_rnr       (build_rnr),
      .build_candidate (build_candidate),
      .build_ttt       (build_ttt),
      .build_desc      (build_desc),
      .build_pace      (pace_write)
  );

  // Header build and commit
  logic                        itt_write_valid;
  logic                        itt_write_accept;
  pidx_t                       itt_write_idx;
  itt_t                        itt_write_data;
  logic                        ttt_write_valid;
  logic                        ttt_write_accept;
  pidx_t                       ttt_write_idx;
  ttt_t                        ttt_write_data;
  logic                        desc_write_valid;
  logic                        desc_write_accept;
  pidx_t                       desc_write_idx;
  logic      [DESC_GROUPS-1:0] desc_write_mask;
  desc_t                       desc_write_data;
  logic                        arm_push;
  arm_t                        arm_entry;
  arm_t                        arm_stamped;
  logic                        direct_valid;
  tx_beat_t                    direct_beat;
  logic                        paced_valid;
  tx_paced_t                   paced_beat;
  logic                        settle_valid;
  logic      [            1:0] settle_direct;
  logic                        settle_release;
  logic                        settle_arm;

  isz_tx_build u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .params           (params),
      .build_valid      (build_valid),
      .build_take       (build_take),
      .build_req        (build_req),
      .build_rnr        (build_rnr),
      .build_candidate  (build_candidate),
      .build_ttt        (build_ttt),
      .build_desc       (build_desc),
      .nack_ends        (nack_ends),
      .desc_alloc_valid (desc_alloc_valid),
      .desc_alloc_ready (desc_alloc_ready),
      .desc_alloc_idx   (desc_alloc_idx),
      .desc_level       (desc_level),
      .itt_write_valid  (itt_write_valid),
      .itt_write_accept (itt_write_accept),
      .itt_write_idx    (itt_write_idx),
      .itt_write_data   (itt_write_data),
      .ttt_write_valid  (ttt_write_valid),
      .ttt_write_accept (ttt_write_accept),
      .ttt_write_idx    (ttt_write_idx),
      .ttt_write_data   (ttt_write_data),
      .desc_write_valid (desc_write_valid),
      .desc_write_accept(desc_write_accept),
      .desc_write_idx   (desc_write_idx),
      .desc_write_mask  (desc_write_mask),
      .desc_write_data  (desc_write_data),
      .arm_push         (arm_push),
      .arm_entry        (arm_entry),
      .direct_valid     (direct_valid),
      .direct_beat      (direct_beat),
      .paced_valid      (paced_valid),
      .paced_beat       (paced_beat),
      .settle_valid     (settle_valid),
      .settle_direct    (settle_direct),
      .settle_release   (settle_release),
      .settle_arm       (settle_arm),
      .enter_valid      (pace_write_valid),
      .enter_conn       (pace_write_conn),
      .far_valid        (far_valid),
      .far_conn         (far_conn),
      .rel_valid        (rel_valid),
      .rel_conn         (rel_conn),
      .rel_mask         (rel_mask),
      .rel_ctx          (rel_ctx),
      .finish_valid     (finish_valid),
      .finish_ready     (finish_ready),
      .finish_ack       (finish_ack),
      .finish_tag       (finish_tag),
      .finish_outcome   (finish_outcome),
      .finish_due       (finish_due),
      .finish_gen       (finish_gen),
      .cnt              (cnt),
      .errq_valid       (errq_valid),
      .errq             (errq)
  );

  // Pool ports, writes ahead of reads
  assign desc_req_valid    = desc_write_valid || desc_read_valid;
  assign desc_req_write    = desc_write_valid;
  assign desc_req_idx      = desc_write_valid ? desc_write_idx : desc_read_idx;
  assign desc_req_mask     = desc_write_mask;
  assign desc_req_wdata    = desc_write_data;
  assign desc_write_accept = desc_write_valid && desc_req_ready;
  assign desc_read_accept  = desc_read_valid && !desc_write_valid && desc_req_ready;

  assign itt_req_valid     = itt_write_valid || itt_read_valid;
  assign itt_req_write     = itt_write_valid;
  assign itt_req_idx       = itt_write_valid ? itt_write_idx : itt_read_idx;
  assign itt_req_mask      = ITT_GROUPS'(1) << ITT_G_DYN;
  assign itt_req_wdata     = itt_write_data;
  assign itt_write_accept  = itt_write_valid && itt_req_ready;
  assign itt_read_accept   = itt_read_valid && !itt_write_valid && itt_req_ready;

  assign ttt_req_valid     = ttt_write_valid || ttt_read_valid;
  assign ttt_req_write     = ttt_write_valid;
  assign ttt_req_idx       = ttt_write_valid ? ttt_write_idx : ttt_read_idx;
  assign ttt_req_mask      = TTT_GROUPS'(1) << TTT_G_DYN;
  assign ttt_req_wdata     = ttt_write_data;
  assign ttt_write_accept  = ttt_write_valid && ttt_req_ready;
  assign ttt_read_accept   = ttt_read_valid && !ttt_write_valid && ttt_req_ready;

  // Track the held header between its build and its entry to the release buffer, so that the
  // departure of the header before it does not overwrite the pacing time that its build wrote
  logic  transit_valid;
  conn_t transit_conn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transit_valid <= 1'b0;
      transit_conn  <= '0;
    end else if (pace_write_valid) begin
      transit_valid <= 1'b1;
      transit_conn  <= pace_write_conn;
    end else if (paced_valid) begin
      transit_valid <= 1'b0;
    end
  end

  assign depart_alone = depart_last && !(transit_valid && transit_conn == depart_conn);

  // Stamp the timer request as it is queued
  always_comb begin
    arm_stamped       = arm_entry;
    arm_stamped.order = order;
  end

  // Output buffers and timer requests
  isz_tx_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .can_reserve_ack (can_reserve_ack),
      .can_reserve_data(can_reserve_data),
      .reserve_valid   (reserve_valid),
      .reserve_ack     (reserve_ack),
      .direct_valid    (direct_valid),
      .direct_beat     (direct_beat),
      .paced_valid     (paced_valid),
      .paced_beat      (paced_beat),
      .settle_valid    (settle_valid),
      .settle_direct   (settle_direct),
      .settle_release  (settle_release),
      .settle_arm      (settle_arm),
      .arm_push        (arm_push),
      .arm_entry       (arm_stamped),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm             (arm),
      .tx_tvalid       (tx_tvalid),
      .tx_tready       (tx_tready),
      .tx_tdata        (tx_tdata),
      .tx_tlast        (tx_tlast),
      .tx_tuser        (tx_tuser),
      .depart_valid    (depart_valid),
      .depart_conn     (depart_conn),
      .depart_gen      (depart_gen),
      .depart_earliest (depart_earliest),
      .depart_last     (depart_last),
      .gap_conn        (gap_conn),
      .gap             (gap),
      .hold_conn       (hold_conn),
      .hold_gen        (hold_gen),
      .hold_found      (hold_found),
      .setup_valid     (setup_valid),
      .setup_conn      (setup_conn)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  for (genvar i = 0; i < WAKES; i++) begin : g_wake_check
    a_wake_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wake_valid[i] && !wake_ready[i] |=> wake_valid[i] && $stable(
        wake[i]
    ));
  end

  a_no_result_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_valid |-> init_done);

  a_no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gnt_valid |-> init_done);

  a_pool_reads_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_rsp_valid |-> $past(
      desc_read_accept, 2
  ));

  a_one_header_in_transit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pace_write_valid |-> !transit_valid || paced_valid);

  a_release_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acq_valid |-> init_done);
`endif

endmodule
