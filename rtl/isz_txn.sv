// Transaction sublayer

module isz_txn #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type req_t = isz_pkg::ulp_req_t,
    parameter type rsp_t = isz_pkg::ulp_rsp_t,
    parameter type dlv_t = isz_pkg::ulp_dlv_t,
    parameter type cpl_t = isz_pkg::ulp_cpl_t,
    parameter int CREDITS = 16
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               init_done,
    input  isz_pkg::time_t                                     now,
    input  isz_pkg::params_t                                   params,
    // ULP streams
    input  logic                                               req_valid,
    output logic                                               req_ready,
    input  req_t                                               req,
    input  logic                                               rsp_valid,
    output logic                                               rsp_ready,
    input  rsp_t                                               rsp,
    output logic                                               dlv_valid,
    input  logic                                               dlv_ready,
    output dlv_t                                               dlv,
    output logic                                               cpl_valid,
    input  logic                                               cpl_ready,
    output cpl_t                                               cpl,
    output logic                                               pull_credit,
    // Deliveries and completions from the receive processor
    input  logic                                               rxd_valid,
    input  dlv_t                                               rxd,
    output logic                                               rxd_credit,
    input  logic                                               rxc_valid,
    input  cpl_t                                               rxc,
    output logic                                               rxc_credit,
    // Held-list walk requests
    input  logic                                               held_valid,
    output logic                                               held_ready,
    input  isz_pkg::conn_t                                     held_conn,
    // Teardown walks from the command port, reclaims from loss recovery
    input  logic                                               teardown_valid,
    output logic                                               teardown_ready,
    input  isz_pkg::conn_t                                     teardown_conn,
    input  logic                                               reclaim_valid,
    output logic                                               reclaim_ready,
    input  isz_pkg::conn_t                                     reclaim_conn,
    // Completion walk service
    input  logic                                               cw_req_valid,
    output logic                                               cw_req_ready,
    input  isz_pkg::conn_t                                     cw_req_conn,
    input  isz_txn_pkg::walk_view_t                            cw_req_ctx,
    output logic                                               cw_rsp_valid,
    output isz_pkg::ctx_txn_t                                  cw_rsp_txn,
    output logic                                               cw_rsp_more,
    // Context store, ULP port
    output logic                                               acq_valid,
    input  logic                                               acq_ready,
    output isz_pkg::conn_t                                     acq_conn,
    input  logic                                               gnt_valid,
    input  isz_pkg::conn_t                                     gnt_conn,
    input  isz_txn_pkg::ulp_view_t                             gnt_ctx,
    output logic                                               rel_valid,
    output isz_pkg::conn_t                                     rel_conn,
    output isz_pkg::seg_mask_t                                 rel_mask,
    output isz_txn_pkg::ulp_view_t                             rel_ctx,
    // ITT pool
    input  logic                                               itt_alloc_valid,
    output logic                                               itt_alloc_ready,
    input  isz_pkg::pidx_t                                     itt_alloc_idx,
    input  logic                    [       isz_pkg::POOL_W:0] itt_level,
    output logic                                               itt_req_valid,
    input  logic                                               itt_req_ready,
    output logic                                               itt_req_write,
    output isz_pkg::pidx_t                                     itt_req_idx,
    output logic                    [ isz_pkg::ITT_GROUPS-1:0] itt_req_mask,
    output isz_pkg::itt_t                                      itt_req_wdata,
    input  logic                                               itt_rsp_valid,
    input  isz_pkg::itt_t                                      itt_rsp_rdata,
    output logic                                               itw_req_valid,
    input  logic                                               itw_req_ready,
    output logic                                               itw_req_write,
    output isz_pkg::pidx_t                                     itw_req_idx,
    output logic                    [ isz_pkg::ITT_GROUPS-1:0] itw_req_mask,
    output isz_pkg::itt_t                                      itw_req_wdata,
    input  logic                                               itw_rsp_valid,
    input  isz_pkg::itt_t                                      itw_rsp_rdata,
    output logic                                               itt_free_valid,
    input  logic                                               itt_free_ready,
    output isz_pkg::pidx_t                                     itt_free_idx,
    // TTT pool
    output logic                                               ttt_req_valid,
    input  logic                                               ttt_req_ready,
    output logic                                               ttt_req_write,
    output isz_pkg::pidx_t                                     ttt_req_idx,
    output logic                    [ isz_pkg::TTT_GROUPS-1:0] ttt_req_mask,
    output isz_pkg::ttt_t                                      ttt_req_wdata,
    input  logic                                               ttt_rsp_valid,
    input  isz_pkg::ttt_t                                      ttt_rsp_rdata,
    output logic                                               ttt_free_valid,
    input  logic                                               ttt_free_ready,
    output isz_pkg::pidx_t                                     ttt_free_idx,
    // Descriptor pool
    output logic                                               desc_req_valid,
    input  logic                                               desc_req_ready,
    output logic                                               desc_req_write,
    output isz_pkg::pidx_t                                     desc_req_idx,
    output logic                    [isz_pkg::DESC_GROUPS-1:0] desc_req_mask,
    output isz_pkg::desc_t                                     desc_req_wdata,
    input  logic                                               desc_rsp_valid,
    input  isz_pkg::desc_t                                     desc_rsp_rdata,
    output logic                                               desc_free_valid,
    input  logic                                               desc_free_ready,
    output isz_pkg::pidx_t                                     desc_free_idx,
    // Timers
    input  isz_pkg::order_t                                    order,
    output logic                                               arm_valid,
    input  logic                                               arm_ready,
    output isz_pkg::arm_t                                      arm,
    input  logic                                               fire_valid,
    output logic                                               fire_ready,
    input  isz_pkg::conn_t                                     fire_conn,
    input  isz_pkg::timer_kind_e                               fire_kind,
    // Scheduler wake
    output logic                                               wake_valid,
    input  logic                                               wake_ready,
    output isz_pkg::wake_t                                     wake,
    // Counters, error queue
    output isz_pkg::cnt_evt_t                                  cnt,
    output logic                                               errq_valid,
    output isz_pkg::errq_entry_t                               errq
);

  import isz_pkg::*;

  localparam int ENGINES = 5;
  localparam int ENGINE_W = 3;
  localparam int REQUEST_CREDITS = 6;
  localparam int ANSWER_CREDITS = 4;
  localparam int HELD_CREDITS = 8;
  localparam int RNR_CREDITS = 2;
  localparam int WALK_CREDITS = 8;
  localparam int RECLAIM_CREDITS = 8;
  localparam int ORDER_DEPTH = 8;
  localparam int RX_COUNT_W = $clog2(CREDITS + 1);

  // Engines on the context port
  localparam int E_REQUEST = 0;
  localparam int E_ANSWER = 1;
  localparam int E_HELD = 2;
  localparam int E_RNR = 3;
  localparam int E_RECLAIM = 4;

  typedef logic [POOL_W:0] itt_free_t;

  logic      [              ENGINES-1:0] engine_acq_valid;
  logic      [              ENGINES-1:0] engine_acq_ready;
  conn_t     [              ENGINES-1:0] engine_acq_conn;
  logic      [              ENGINES-1:0] engine_gnt_valid;
  logic      [              ENGINES-1:0] engine_rel_valid;
  logic      [              ENGINES-1:0] engine_rel_ready;
  conn_t     [              ENGINES-1:0] engine_rel_conn;
  seg_mask_t [              ENGINES-1:0] engine_rel_mask;
  ctx_txn_t  [              ENGINES-1:0] engine_rel_txn;
  ctx_rcv_t                              answer_rel_rcv;
  ctx_rwin_t                             answer_rel_rwin;
  ctx_rcv_t                              held_rel_rcv;
  ctx_ctl_t                              reclaim_rel_ctl;
  ctx_snd_t                              reclaim_rel_snd;
  ctx_rcv_t                              reclaim_rel_rcv;

  // Acquire arbitration, in grant order
  logic      [              ENGINES-1:0] acq_pick;
  logic                                  acq_load;
  logic                                  order_ready;
  logic                                  order_valid;
  logic      [             ENGINE_W-1:0] order_engine;
  logic      [             ENGINE_W-1:0] acq_engine;
  logic      [$clog2(ORDER_DEPTH+1)-1:0] unused_order_level;

  isz_rr_arb #(
      .N(ENGINES)
  ) u_acq_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (engine_acq_valid),
      .gnt    (acq_pick),
      .advance(acq_load)
  );

  assign acq_load = (!acq_valid || acq_ready) && engine_acq_valid != '0 && order_ready;
  assign engine_acq_ready = acq_load ? acq_pick : '0;

  always_comb begin
    acq_engine = '0;
    for (int n = 0; n < ENGINES; n++) begin
      if (acq_pick[n]) acq_engine = ENGINE_W'(n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid <= 1'b0;
      acq_conn  <= '0;
    end else if (!acq_valid || acq_ready) begin
      acq_valid <= acq_load;
      if (acq_load) acq_conn <= engine_acq_conn[acq_engine];
    end
  end

  isz_fifo #(
      .T    (logic [ENGINE_W-1:0]),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(acq_load),
      .s_ready(order_ready),
      .s_data (acq_engine),
      .m_valid(order_valid),
      .m_ready(gnt_valid),
      .m_data (order_engine),
      .level  (unused_order_level)
  );

  // Hand each grant to the engine that asked
  always_comb begin
    engine_gnt_valid = '0;
    if (gnt_valid) engine_gnt_valid[order_engine] = 1'b1;
  end

  // Release arbitration, one per cycle
  logic [ENGINES-1:0] rel_pick;
  isz_txn_pkg::ulp_view_t rel_next;

  isz_rr_arb #(
      .N(ENGINES)
  ) u_rel_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (engine_rel_valid),
      .gnt    (rel_pick),
      .advance(engine_rel_valid != '0)
  );

  assign engine_rel_ready = rel_pick;

  // The store writes only masked segments, so a segment with one writer needs no select
  always_comb begin
    rel_next.ctl  = reclaim_rel_ctl;
    rel_next.snd  = reclaim_rel_snd;
    rel_next.rwin = answer_rel_rwin;
    rel_next.rcv  = answer_rel_rcv & {$bits(ctx_rcv_t) {rel_pick[E_ANSWER]}};
    rel_next.rcv |= held_rel_rcv & {$bits(ctx_rcv_t) {rel_pick[E_HELD]}};
    rel_next.rcv |= reclaim_rel_rcv & {$bits(ctx_rcv_t) {rel_pick[E_RECLAIM]}};
    rel_next.txn = '0;
    for (int n = 0; n < ENGINES; n++) begin
      rel_next.txn |= engine_rel_txn[n] & {$bits(ctx_txn_t) {rel_pick[n]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_conn  <= '0;
      rel_mask  <= '0;
    end else begin
      rel_valid <= engine_rel_valid != '0;
      rel_conn  <= '0;
      rel_mask  <= '0;
      for (int n = 0; n < ENGINES; n++) begin
        if (rel_pick[n]) begin
          rel_conn <= engine_rel_conn[n];
          rel_mask <= engine_rel_mask[n];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rel_ctx <= rel_next;
  end

  // ITT access port 0: request writes, RNR reads and walk reads
  logic                   request_itt_valid;
  logic                   request_itt_ready;
  pidx_t                  request_itt_idx;
  logic  [ITT_GROUPS-1:0] request_itt_mask;
  itt_t                   request_itt_wdata;
  logic                   rnr_itt_valid;
  logic                   rnr_itt_ready;
  pidx_t                  rnr_itt_idx;
  logic                   reclaim_itt_valid;
  logic                   reclaim_itt_ready;
  pidx_t                  reclaim_itt_idx;
  logic  [           2:0] itt_pick;

  isz_rr_arb #(
      .N(3)
  ) u_itt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({reclaim_itt_valid, rnr_itt_valid, request_itt_valid}),
      .gnt    (itt_pick),
      .advance(itt_req_valid && itt_req_ready)
  );

  assign itt_req_valid = request_itt_valid || rnr_itt_valid || reclaim_itt_valid;
  assign itt_req_write = itt_pick[0];
  assign itt_req_mask  = itt_pick[0] ? request_itt_mask : '0;
  assign itt_req_wdata = request_itt_wdata;

  always_comb begin
    itt_req_idx = request_itt_idx;
    if (itt_pick[1]) itt_req_idx = rnr_itt_idx;
    if (itt_pick[2]) itt_req_idx = reclaim_itt_idx;
  end

  assign request_itt_ready = itt_pick[0] && itt_req_ready;
  assign rnr_itt_ready     = itt_pick[1] && itt_req_ready;
  assign reclaim_itt_ready = itt_pick[2] && itt_req_ready;

  // TTT access: answers, held walks, RNR fires, teardown and reclaim walks
  localparam int T_ANSWER = 0;
  localparam int T_HELD = 1;
  localparam int T_RNR = 2;
  localparam int T_RECLAIM = 3;
  localparam int T_USERS = 4;

  logic  [T_USERS-1:0]                 engine_ttt_valid;
  logic  [T_USERS-1:0]                 engine_ttt_write;
  pidx_t [T_USERS-1:0]                 engine_ttt_idx;
  logic  [T_USERS-1:0][TTT_GROUPS-1:0] engine_ttt_mask;
  ttt_t  [T_USERS-1:0]                 engine_ttt_wdata;
  logic  [T_USERS-1:0]                 ttt_pick;

  isz_rr_arb #(
      .N(T_USERS)
  ) u_ttt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (engine_ttt_valid),
      .gnt    (ttt_pick),
      .advance(ttt_req_valid && ttt_req_ready)
  );

  assign ttt_req_valid = engine_ttt_valid != '0;

  always_comb begin
    ttt_req_write = 1'b0;
    ttt_req_idx   = '0;
    ttt_req_mask  = '0;
    ttt_req_wdata = '0;
    for (int n = 0; n < T_USERS; n++) begin
      if (ttt_pick[n]) begin
        ttt_req_write = engine_ttt_write[n];
        ttt_req_idx   = engine_ttt_idx[n];
        ttt_req_mask  = engine_ttt_mask[n];
        ttt_req_wdata = engine_ttt_wdata[n];
      end
    end
  end

  // Output queues: every writer holds credits for its own share
  logic      [2:0] dlv_in_valid;
  dlv_t      [2:0] dlv_in;
  logic      [2:0] dlv_popped;
  logic      [3:0] cpl_in_valid;
  cpl_t      [3:0] cpl_in;
  logic      [3:0] cpl_popped;
  logic      [2:0] wake_in_valid;
  wake_t     [2:0] wake_in;
  logic      [2:0] wake_popped;
  logic      [3:0] arm_in_valid;
  arm_t      [3:0] arm_in;
  logic      [3:0] arm_popped;
  logic      [2:0] itt_free_in_valid;
  itt_free_t [2:0] itt_free_in;
  logic      [2:0] itt_free_popped;
  itt_free_t       itt_free_out;
  logic      [3:0] ttt_free_in_valid;
  pidx_t     [3:0] ttt_free_in;
  logic      [3:0] ttt_free_popped;
  logic            desc_free_in_valid;
  pidx_t           desc_free_in;
  logic            desc_free_popped;

  assign dlv_in_valid[0] = rxd_valid;
  assign dlv_in[0]       = rxd;
  assign rxd_credit      = dlv_popped[0];
  assign cpl_in_valid[0] = rxc_valid;
  assign cpl_in[0]       = rxc;
  assign rxc_credit      = cpl_popped[0];

  isz_txn_queue #(
      .T      (dlv_t),
      .WRITERS(3),
      .SHARE  ('{CREDITS, HELD_CREDITS, RNR_CREDITS, 0})
  ) u_dlv_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dlv_in_valid),
      .s_data (dlv_in),
      .m_valid(dlv_valid),
      .m_ready(dlv_ready),
      .m_data (dlv),
      .popped (dlv_popped)
  );

  isz_txn_queue #(
      .T      (cpl_t),
      .WRITERS(4),
      .SHARE  ('{CREDITS, REQUEST_CREDITS, WALK_CREDITS, RECLAIM_CREDITS})
  ) u_cpl_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cpl_in_valid),
      .s_data (cpl_in),
      .m_valid(cpl_valid),
      .m_ready(cpl_ready),
      .m_data (cpl),
      .popped (cpl_popped)
  );

  isz_txn_queue #(
      .T      (wake_t),
      .WRITERS(3),
      .SHARE  ('{REQUEST_CREDITS, ANSWER_CREDITS, RNR_CREDITS, 0})
  ) u_wake_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wake_in_valid),
      .s_data (wake_in),
      .m_valid(wake_valid),
      .m_ready(wake_ready),
      .m_data (wake),
      .popped (wake_popped)
  );

  // Stamp the timer requests as they are queued
  arm_t [3:0] arm_stamped;

  always_comb begin
    for (int e = 0; e < 4; e++) begin
      arm_stamped[e]       = arm_in[e];
      arm_stamped[e].order = order;
    end
  end

  isz_txn_queue #(
      .T      (arm_t),
      .WRITERS(4),
      .SHARE  ('{ANSWER_CREDITS, RNR_CREDITS, REQUEST_CREDITS, RECLAIM_CREDITS})
  ) u_arm_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(arm_in_valid),
      .s_data (arm_stamped),
      .m_valid(arm_valid),
      .m_ready(arm_ready),
      .m_data (arm),
      .popped (arm_popped)
  );

  isz_txn_queue #(
      .T      (itt_free_t),
      .WRITERS(3),
      .SHARE  ('{REQUEST_CREDITS, WALK_CREDITS, RECLAIM_CREDITS, 0})
  ) u_itt_free_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(itt_free_in_valid),
      .s_data (itt_free_in),
      .m_valid(itt_free_valid),
      .m_ready(itt_free_ready),
      .m_data (itt_free_out),
      .popped (itt_free_popped)
  );

  assign itt_free_idx = itt_free_out[POOL_W-1:0];

  // Return one pull credit per pull entry freed
  assign pull_credit  = itt_free_valid && itt_free_ready && itt_free_out[POOL_W];

  isz_txn_queue #(
      .T      (pidx_t),
      .WRITERS(4),
      .SHARE  ('{ANSWER_CREDITS, HELD_CREDITS, RECLAIM_CREDITS, RNR_CREDITS})
  ) u_ttt_free_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ttt_free_in_valid),
      .s_data (ttt_free_in),
      .m_valid(ttt_free_valid),
      .m_ready(ttt_free_ready),
      .m_data (ttt_free_idx),
      .popped (ttt_free_popped)
  );

  logic                                 desc_free_in_ready;
  logic [$clog2(RECLAIM_CREDITS+1)-1:0] unused_desc_free_level;

  isz_fifo #(
      .T    (pidx_t),
      .DEPTH(RECLAIM_CREDITS)
  ) u_desc_free_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(desc_free_in_valid),
      .s_ready(desc_free_in_ready),
      .s_data (desc_free_in),
      .m_valid(desc_free_valid),
      .m_ready(desc_free_ready),
      .m_data (desc_free_idx),
      .level  (unused_desc_free_level)
  );

  assign desc_free_popped = desc_free_valid && desc_free_ready;

  // ULP requests
  isz_txn_request #(
      .req_t         (req_t),
      .cpl_t         (cpl_t),
      .OUTPUT_CREDITS(REQUEST_CREDITS)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .now            (now),
      .params         (params),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .itt_alloc_valid(itt_alloc_valid),
      .itt_alloc_ready(itt_alloc_ready),
      .itt_alloc_idx  (itt_alloc_idx),
      .itt_level      (itt_level),
      .acq_valid      (engine_acq_valid[E_REQUEST]),
      .acq_ready      (engine_acq_ready[E_REQUEST]),
      .acq_conn       (engine_acq_conn[E_REQUEST]),
      .gnt_valid      (engine_gnt_valid[E_REQUEST]),
      .gnt_conn       (gnt_conn),
      .gnt_ctx        (gnt_ctx),
      .rel_valid      (engine_rel_valid[E_REQUEST]),
      .rel_ready      (engine_rel_ready[E_REQUEST]),
      .rel_conn       (engine_rel_conn[E_REQUEST]),
      .rel_mask       (engine_rel_mask[E_REQUEST]),
      .rel_txn        (engine_rel_txn[E_REQUEST]),
      .itt_valid      (request_itt_valid),
      .itt_ready      (request_itt_ready),
      .itt_idx        (request_itt_idx),
      .itt_mask       (request_itt_mask),
      .itt_wdata      (request_itt_wdata),
      .cpl_valid      (cpl_in_valid[1]),
      .cpl_data       (cpl_in[1]),
      .cpl_popped     (cpl_popped[1]),
      .wake_valid     (wake_in_valid[0]),
      .wake_data      (wake_in[0]),
      .wake_popped    (wake_popped[0]),
      .arm_valid      (arm_in_valid[2]),
      .arm_data       (arm_in[2]),
      .arm_popped     (arm_popped[2]),
      .free_valid     (itt_free_in_valid[0]),
      .free_data      (itt_free_in[0]),
      .free_popped    (itt_free_popped[0])
  );

  // ULP answers
  logic  answer_held_valid;
  conn_t answer_held_conn;
  logic  answer_held_popped;
  logic  answer_stale;

  isz_txn_answer #(
      .CFG           (CFG),
      .rsp_t         (rsp_t),
      .OUTPUT_CREDITS(ANSWER_CREDITS)
  ) u_answer (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .now          (now),
      .rsp_valid    (rsp_valid),
      .rsp_ready    (rsp_ready),
      .rsp          (rsp),
      .acq_valid    (engine_acq_valid[E_ANSWER]),
      .acq_ready    (engine_acq_ready[E_ANSWER]),
      .acq_conn     (engine_acq_conn[E_ANSWER]),
      .gnt_valid    (engine_gnt_valid[E_ANSWER]),
      .gnt_conn     (gnt_conn),
      .gnt_ctx      (gnt_ctx),
      .rel_valid    (engine_rel_valid[E_ANSWER]),
      .rel_ready    (engine_rel_ready[E_ANSWER]),
      .rel_conn     (engine_rel_conn[E_ANSWER]),
      .rel_mask     (engine_rel_mask[E_ANSWER]),
      .rel_rcv      (answer_rel_rcv),
      .rel_rwin     (answer_rel_rwin),
      .rel_txn      (engine_rel_txn[E_ANSWER]),
      .ttt_valid    (engine_ttt_valid[T_ANSWER]),
      .ttt_ready    (ttt_pick[T_ANSWER] && ttt_req_ready),
      .ttt_write    (engine_ttt_write[T_ANSWER]),
      .ttt_idx      (engine_ttt_idx[T_ANSWER]),
      .ttt_mask     (engine_ttt_mask[T_ANSWER]),
      .ttt_wdata    (engine_ttt_wdata[T_ANSWER]),
      .ttt_rsp_valid(ttt_rsp_valid),
      .ttt_rsp_rdata(ttt_rsp_rdata),
      .wake_valid   (wake_in_valid[1]),
      .wake_data    (wake_in[1]),
      .wake_popped  (wake_popped[1]),
      .arm_valid    (arm_in_valid[0]),
      .arm_data     (arm_in[0]),
      .arm_popped   (arm_popped[0]),
      .free_valid   (ttt_free_in_valid[0]),
      .free_data    (ttt_free_in[0]),
      .free_popped  (ttt_free_popped[0]),
      .held_valid   (answer_held_valid),
      .held_conn    (answer_held_conn),
      .held_popped  (answer_held_popped),
      .stale        (answer_stale)
  );

  // Held-list walks
  isz_txn_held #(
      .dlv_t         (dlv_t),
      .OUTPUT_CREDITS(HELD_CREDITS),
      .INNER_CREDITS (ANSWER_CREDITS)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .held_valid   (held_valid),
      .held_ready   (held_ready),
      .held_conn    (held_conn),
      .inner_valid  (answer_held_valid),
      .inner_conn   (answer_held_conn),
      .inner_popped (answer_held_popped),
      .acq_valid    (engine_acq_valid[E_HELD]),
      .acq_ready    (engine_acq_ready[E_HELD]),
      .acq_conn     (engine_acq_conn[E_HELD]),
      .gnt_valid    (engine_gnt_valid[E_HELD]),
      .gnt_conn     (gnt_conn),
      .gnt_ctx      (gnt_ctx),
      .rel_valid    (engine_rel_valid[E_HELD]),
      .rel_ready    (engine_rel_ready[E_HELD]),
      .rel_conn     (engine_rel_conn[E_HELD]),
      .rel_mask     (engine_rel_mask[E_HELD]),
      .rel_rcv      (held_rel_rcv),
      .rel_txn      (engine_rel_txn[E_HELD]),
      .ttt_valid    (engine_ttt_valid[T_HELD]),
      .ttt_ready    (ttt_pick[T_HELD] && ttt_req_ready),
      .ttt_write    (engine_ttt_write[T_HELD]),
      .ttt_idx      (engine_ttt_idx[T_HELD]),
      .ttt_mask     (engine_ttt_mask[T_HELD]),
      .ttt_wdata    (engine_ttt_wdata[T_HELD]),
      .ttt_rsp_valid(ttt_rsp_valid),
      .ttt_rsp_rdata(ttt_rsp_rdata),
      .dlv_valid    (dlv_in_valid[1]),
      .dlv_data     (dlv_in[1]),
      .dlv_popped   (dlv_popped[1]),
      .free_valid   (ttt_free_in_valid[1]),
      .free_data    (ttt_free_in[1]),
      .free_popped  (ttt_free_popped[1])
  );

  // Hand each timer fire to its engine
  logic rnr_fire_valid;
  logic rnr_fire_ready;
  logic reclaim_fire_valid;
  logic reclaim_fire_ready;

  assign rnr_fire_valid     = fire_valid && fire_kind == TK_RNR;
  assign reclaim_fire_valid = fire_valid && fire_kind == TK_RECLAIM;

  always_comb begin
    case (fire_kind)
      TK_RNR:     fire_ready = rnr_fire_ready;
      TK_RECLAIM: fire_ready = reclaim_fire_ready;
      default:    fire_ready = init_done;
    endcase
  end

  // RNR timer fires
  logic rnr_stale;

  isz_txn_rnr #(
      .dlv_t         (dlv_t),
      .OUTPUT_CREDITS(RNR_CREDITS)
  ) u_rnr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .now          (now),
      .fire_valid   (rnr_fire_valid),
      .fire_ready   (rnr_fire_ready),
      .fire_conn    (fire_conn),
      .acq_valid    (engine_acq_valid[E_RNR]),
      .acq_ready    (engine_acq_ready[E_RNR]),
      .acq_conn     (engine_acq_conn[E_RNR]),
      .gnt_valid    (engine_gnt_valid[E_RNR]),
      .gnt_conn     (gnt_conn),
      .gnt_ctx      (gnt_ctx),
      .rel_valid    (engine_rel_valid[E_RNR]),
      .rel_ready    (engine_rel_ready[E_RNR]),
      .rel_conn     (engine_rel_conn[E_RNR]),
      .rel_mask     (engine_rel_mask[E_RNR]),
      .rel_txn      (engine_rel_txn[E_RNR]),
      .itt_valid    (rnr_itt_valid),
      .itt_ready    (rnr_itt_ready),
      .itt_idx      (rnr_itt_idx),
      .itt_rsp_valid(itt_rsp_valid),
      .itt_rsp_rdata(itt_rsp_rdata),
      .ttt_valid    (engine_ttt_valid[T_RNR]),
      .ttt_ready    (ttt_pick[T_RNR] && ttt_req_ready),
      .ttt_write    (engine_ttt_write[T_RNR]),
      .ttt_idx      (engine_ttt_idx[T_RNR]),
      .ttt_mask     (engine_ttt_mask[T_RNR]),
      .ttt_wdata    (engine_ttt_wdata[T_RNR]),
      .ttt_rsp_valid(ttt_rsp_valid),
      .ttt_rsp_rdata(ttt_rsp_rdata),
      .dlv_valid    (dlv_in_valid[2]),
      .dlv_data     (dlv_in[2]),
      .dlv_popped   (dlv_popped[2]),
      .wake_valid   (wake_in_valid[2]),
      .wake_data    (wake_in[2]),
      .wake_popped  (wake_popped[2]),
      .arm_valid    (arm_in_valid[1]),
      .arm_data     (arm_in[1]),
      .arm_popped   (arm_popped[1]),
      .free_valid   (ttt_free_in_valid[3]),
      .free_data    (ttt_free_in[3]),
      .free_popped  (ttt_free_popped[3]),
      .stale        (rnr_stale)
  );

  // Teardown and reclaim walks
  logic reclaim_stale;

  isz_txn_reclaim #(
      .cpl_t         (cpl_t),
      .OUTPUT_CREDITS(RECLAIM_CREDITS),
      .ARM_CREDITS   (RECLAIM_CREDITS)
  ) u_reclaim (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .now             (now),
      .params          (params),
      .teardown_valid  (teardown_valid),
      .teardown_ready  (teardown_ready),
      .teardown_conn   (teardown_conn),
      .reclaim_valid   (reclaim_valid),
      .reclaim_ready   (reclaim_ready),
      .reclaim_conn    (reclaim_conn),
      .fire_valid      (reclaim_fire_valid),
      .fire_ready      (reclaim_fire_ready),
      .fire_conn       (fire_conn),
      .acq_valid       (engine_acq_valid[E_RECLAIM]),
      .acq_ready       (engine_acq_ready[E_RECLAIM]),
      .acq_conn        (engine_acq_conn[E_RECLAIM]),
      .gnt_valid       (engine_gnt_valid[E_RECLAIM]),
      .gnt_conn        (gnt_conn),
      .gnt_ctx         (gnt_ctx),
      .rel_valid       (engine_rel_valid[E_RECLAIM]),
      .rel_ready       (engine_rel_ready[E_RECLAIM]),
      .rel_conn        (engine_rel_conn[E_RECLAIM]),
      .rel_mask        (engine_rel_mask[E_RECLAIM]),
      .rel_ctl         (reclaim_rel_ctl),
      .rel_snd         (reclaim_rel_snd),
      .rel_rcv         (reclaim_rel_rcv),
      .rel_txn         (engine_rel_txn[E_RECLAIM]),
      .itt_valid       (reclaim_itt_valid),
      .itt_ready       (reclaim_itt_ready),
      .itt_idx         (reclaim_itt_idx),
      .itt_rsp_valid   (itt_rsp_valid),
      .itt_rsp_rdata   (itt_rsp_rdata),
      .ttt_valid       (engine_ttt_valid[T_RECLAIM]),
      .ttt_ready       (ttt_pick[T_RECLAIM] && ttt_req_ready),
      .ttt_write       (engine_ttt_write[T_RECLAIM]),
      .ttt_idx         (engine_ttt_idx[T_RECLAIM]),
      .ttt_mask        (engine_ttt_mask[T_RECLAIM]),
      .ttt_wdata       (engine_ttt_wdata[T_RECLAIM]),
      .ttt_rsp_valid   (ttt_rsp_valid),
      .ttt_rsp_rdata   (ttt_rsp_rdata),
      .desc_valid      (desc_req_valid),
      .desc_ready      (desc_req_ready),
      .desc_idx        (desc_req_idx),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp_rdata  (desc_rsp_rdata),
      .cpl_valid       (cpl_in_valid[3]),
      .cpl_data        (cpl_in[3]),
      .cpl_popped      (cpl_popped[3]),
      .itt_free_valid  (itt_free_in_valid[2]),
      .itt_free_data   (itt_free_in[2]),
      .itt_free_popped (itt_free_popped[2]),
      .ttt_free_valid  (ttt_free_in_valid[2]),
      .ttt_free_data   (ttt_free_in[2]),
      .ttt_free_popped (ttt_free_popped[2]),
      .desc_free_valid (desc_free_in_valid),
      .desc_free_data  (desc_free_in),
      .desc_free_popped(desc_free_popped),
      .arm_valid       (arm_in_valid[3]),
      .arm_data        (arm_in[3]),
      .arm_popped      (arm_popped[3]),
      .errq_valid      (errq_valid),
      .errq            (errq),
      .stale           (reclaim_stale)
  );

  // The walk only reads descriptors
  assign desc_req_write = 1'b0;
  assign desc_req_mask  = '0;
  assign desc_req_wdata = '0;

  // Completion walk for the loss unit
  isz_txn_complete #(
      .cpl_t         (cpl_t),
      .OUTPUT_CREDITS(WALK_CREDITS)
  ) u_complete (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cw_req_valid (cw_req_valid),
      .cw_req_ready (cw_req_ready),
      .cw_req_conn  (cw_req_conn),
      .cw_req_ctx   (cw_req_ctx),
      .cw_rsp_valid (cw_rsp_valid),
      .cw_rsp_txn   (cw_rsp_txn),
      .cw_rsp_more  (cw_rsp_more),
      .itw_req_valid(itw_req_valid),
      .itw_req_ready(itw_req_ready),
      .itw_req_write(itw_req_write),
      .itw_req_idx  (itw_req_idx),
      .itw_req_mask (itw_req_mask),
      .itw_req_wdata(itw_req_wdata),
      .itw_rsp_valid(itw_rsp_valid),
      .itw_rsp_rdata(itw_rsp_rdata),
      .cpl_valid    (cpl_in_valid[2]),
      .cpl_data     (cpl_in[2]),
      .cpl_popped   (cpl_popped[2]),
      .free_valid   (itt_free_in_valid[1]),
      .free_data    (itt_free_in[1]),
      .free_popped  (itt_free_popped[1])
  );

  // Counters. Two stale fires in one cycle are counted over two cycles.
  logic [1:0] stale_timers;
  logic [1:0] stale_timers_next;

  assign stale_timers_next = stale_timers + 2'(rnr_stale) + 2'(reclaim_stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt          <= '0;
      stale_timers <= '0;
    end else begin
      cnt                   <= '0;
      cnt[CNT_STALE_ANSWER] <= answer_stale;
      cnt[CNT_STALE_TIMER]  <= stale_timers_next != '0;
      stale_timers          <= stale_timers_next - 2'(stale_timers_next != '0);
    end
  end

  // Entries the receive processor holds in the shared queues
  logic [RX_COUNT_W-1:0] rxd_held;
  logic [RX_COUNT_W-1:0] rxc_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_held <= '0;
      rxc_held <= '0;
    end else begin
      rxd_held <= rxd_held + RX_COUNT_W'(rxd_valid) - RX_COUNT_W'(rxd_credit);
      rxc_held <= rxc_held + RX_COUNT_W'(rxc_valid) - RX_COUNT_W'(rxc_credit);
    end
  end

  // Inputs read only by the assertions
  logic unused_inputs;

  assign unused_inputs = ^{cw_req_conn, rxd_held, rxc_held};

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_grant_has_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gnt_valid |-> order_valid);

  a_acquire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_conn
  ));

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(rel_pick));

  a_rx_deliveries_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(rxd_held) <= CREDITS);

  a_rx_completions_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(rxc_held) <= CREDITS);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !init_done |-> !req_ready && !rsp_ready && !held_ready && !cw_req_ready && !fire_ready &&
      !teardown_ready && !reclaim_ready);

  a_desc_free_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      desc_free_in_valid |-> desc_free_in_ready);

  a_completion_walk_conn :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cw_req_valid |-> 32'(cw_req_conn) < CFG.conns);
`endif

endmodule
