// Reliable-transport engine top

module isz_transport #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type req_t = isz_pkg::ulp_req_t,
    parameter type rsp_t = isz_pkg::ulp_rsp_t,
    parameter type dlv_t = isz_pkg::ulp_dlv_t,
    parameter type cpl_t = isz_pkg::ulp_cpl_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  isz_pkg::time_t       now_ns,
    // ULP requests
    input  logic                 req_valid,
    output logic                 req_ready,
    input  req_t                 req,
    // ULP target responses
    input  logic                 rsp_valid,
    output logic                 rsp_ready,
    input  rsp_t                 rsp,
    // Deliveries
    output logic                 dlv_valid,
    input  logic                 dlv_ready,
    output dlv_t                 dlv,
    // Completions
    output logic                 cpl_valid,
    input  logic                 cpl_ready,
    output cpl_t                 cpl,
    output logic                 pull_credit,
    // Received headers
    input  logic                 rx_tvalid,
    output logic                 rx_tready,
    input  logic          [255:0] rx_tdata,
    input  logic                 rx_tlast,
    input  logic          [ 63:0] rx_tuser,
    // Transmitted headers
    output logic                 tx_tvalid,
    input  logic                 tx_tready,
    output logic          [255:0] tx_tdata,
    output logic                 tx_tlast,
    output logic          [ 63:0] tx_tuser,
    // Registers
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic          [ 15:0] s_axil_awaddr,
    input  logic          [  2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic          [ 31:0] s_axil_wdata,
    input  logic          [  3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic          [  1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic          [ 15:0] s_axil_araddr,
    input  logic          [  2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic          [ 31:0] s_axil_rdata,
    output logic          [  1:0] s_axil_rresp,
    output logic                 irq
);

  import isz_pkg::*;

  localparam int POOL_DEPTH = pool_entries(CFG);
  localparam int NUM_ARM = 4;
  localparam int NUM_ERRQ = 4;

  // Reset synchronizer
  logic rst_sync_n;

  isz_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // Init sweep status
  logic ctx_init_done;
  logic desc_init_done;
  logic itt_init_done;
  logic ttt_init_done;
  logic ttt_tag_init_done;
  logic wheel_init_done;
  logic tx_init_done;
  logic rx_init_done;
  logic init_done;

  assign init_done = ctx_init_done && desc_init_done && itt_init_done && ttt_init_done &&
                     ttt_tag_init_done && wheel_init_done && tx_init_done && rx_init_done;

  // Parameters
  params_t                params;
  isz_rue_pkg::rue_param_t rue_params;

  // Context store ports. Only the transmit port takes grants out of its request order, so
  // only it reads the lock slots.
  logic      [NUM_CTX_PORTS-1:0] acq_valid;
  logic      [NUM_CTX_PORTS-1:0] acq_ready;
  conn_t     [NUM_CTX_PORTS-1:0] acq_conn;
  logic      [NUM_CTX_PORTS-1:0] gnt_valid;
  conn_t     [NUM_CTX_PORTS-1:0] gnt_conn;
  // verilator lint_off UNUSEDSIGNAL
  logic      [NUM_CTX_PORTS-1:0][CTX_SLOT_W-1:0] acq_slot;
  logic      [NUM_CTX_PORTS-1:0][CTX_SLOT_W-1:0] gnt_slot;
  // verilator lint_on UNUSEDSIGNAL
  ctx_t      [NUM_CTX_PORTS-1:0] gnt_ctx;
  logic      [NUM_CTX_PORTS-1:0] rel_valid;
  conn_t     [NUM_CTX_PORTS-1:0] rel_conn;
  seg_mask_t [NUM_CTX_PORTS-1:0] rel_mask;
  ctx_t      [NUM_CTX_PORTS-1:0] rel_ctx;

  isz_ctx_store #(
      .CFG     (CFG),
      .MAX_HELD(CTX_HELD),
      .VIEWS   (CTX_VIEWS),
      .PASS    (CTX_PASS)
  ) u_ctx_store (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .init_done(ctx_init_done),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq_conn (acq_conn),
      .acq_slot (acq_slot),
      .gnt_valid(gnt_valid),
      .gnt_conn (gnt_conn),
      .gnt_slot (gnt_slot),
      .gnt_ctx  (gnt_ctx),
      .rel_valid(rel_valid),
      .rel_conn (rel_conn),
      .rel_mask (rel_mask),
      .rel_ctx  (rel_ctx)
  );

  // Descriptor pool: ports 0 scheduler, 1 loss recovery, 2 txn walk; frees 0 loss recovery, 1 txn walk
  logic                                desc_alloc_valid;
  logic                                desc_alloc_ready;
  pidx_t                               desc_alloc_idx;
  logic    [POOL_W:0]                  desc_level;
  logic    [2:0]                       desc_req_valid;
  logic    [2:0]                       desc_req_ready;
  logic    [2:0]                       desc_req_write;
  pidx_t   [2:0]                       desc_req_idx;
  logic    [2:0][DESC_GROUPS-1:0]      desc_req_mask;
  desc_t   [2:0]                       desc_req_wdata;
  logic    [2:0]                       desc_rsp_valid;
  desc_t   [2:0]                       desc_rsp_rdata;
  logic    [1:0]                       desc_free_valid;
  logic    [1:0]                       desc_free_ready;
  pidx_t   [1:0]                       desc_free_idx;

  isz_pool #(
      .T      (desc_t),
      .DEPTH  (POOL_DEPTH),
      .NGROUP (DESC_GROUPS),
      .GROUP_W(DESC_GW),
      .NPORT  (3),
      .NFREE  (2)
  ) u_desc_pool (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .init_done  (desc_init_done),
      .alloc_valid(desc_alloc_valid),
      .alloc_ready(desc_alloc_ready),
      .alloc_idx  (desc_alloc_idx),
      .free_valid (desc_free_valid),
      .free_ready (desc_free_ready),
      .free_idx   (desc_free_idx),
      .level      (desc_level),
      .req_valid  (desc_req_valid),
      .req_ready  (desc_req_ready),
      .req_write  (desc_req_write),
      .req_idx    (desc_req_idx),
      .req_mask   (desc_req_mask),
      .req_wdata  (desc_req_wdata),
      .rsp_valid  (desc_rsp_valid),
      .rsp_rdata  (desc_rsp_rdata)
  );

  // ITT pool: 0 txn, 1 completion walk, 2 scheduler, 3 receive, 4 loss recovery, 5 receive writes
  logic                                itt_alloc_valid;
  logic                                itt_alloc_ready;
  pidx_t                               itt_alloc_idx;
  logic    [POOL_W:0]                  itt_level;
  logic    [5:0]                       itt_req_valid;
  logic    [5:0]                       itt_req_ready;
  logic    [5:0]                       itt_req_write;
  pidx_t   [5:0]                       itt_req_idx;
  logic    [5:0][ITT_GROUPS-1:0]       itt_req_mask;
  itt_t    [5:0]                       itt_req_wdata;
  logic    [5:0]                       itt_rsp_valid;
  itt_t    [5:0]                       itt_rsp_rdata;
  logic                                itt_free_valid;
  logic                                itt_free_ready;
  pidx_t                               itt_free_idx;

  isz_pool #(
      .T      (itt_t),
      .DEPTH  (POOL_DEPTH),
      .NGROUP (ITT_GROUPS),
      .GROUP_W(ITT_GW),
      .NPORT  (6),
      .NFREE  (1)
  ) u_itt_pool (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .init_done  (itt_init_done),
      .alloc_valid(itt_alloc_valid),
      .alloc_ready(itt_alloc_ready),
      .alloc_idx  (itt_alloc_idx),
      .free_valid (itt_free_valid),
      .free_ready (itt_free_ready),
      .free_idx   (itt_free_idx),
      .level      (itt_level),
      .req_valid  (itt_req_valid),
      .req_ready  (itt_req_ready),
      .req_write  (itt_req_write),
      .req_idx    (itt_req_idx),
      .req_mask   (itt_req_mask),
      .req_wdata  (itt_req_wdata),
      .rsp_valid  (itt_rsp_valid),
      .rsp_rdata  (itt_rsp_rdata)
  );

  // The receive write port never reads
  logic unused_itt_write_rsp;

  assign unused_itt_write_rsp = ^{itt_rsp_valid[5], itt_rsp_rdata[5]};

  // TTT pool: 0 receive, 1 txn, 2 scheduler, 3 loss recovery; frees 0 txn, 1 loss recovery, 2 receive
  logic                                ttt_pool_valid;
  logic                                ttt_pool_ready;
  pidx_t                               ttt_pool_idx;
  logic    [POOL_W:0]                  ttt_pool_level;
  logic                                ttt_alloc_valid;
  logic                                ttt_alloc_ready;
  pidx_t                               ttt_alloc_idx;
  atag_t                               ttt_alloc_tag;
  logic    [POOL_W:0]                  ttt_level;
  logic    [3:0]                       ttt_req_valid;
  logic    [3:0]                       ttt_req_ready;
  logic    [3:0]                       ttt_req_write;
  pidx_t   [3:0]                       ttt_req_idx;
  logic    [3:0][TTT_GROUPS-1:0]       ttt_req_mask;
  ttt_t    [3:0]                       ttt_req_wdata;
  logic    [3:0]                       ttt_rsp_valid;
  ttt_t    [3:0]                       ttt_rsp_rdata;
  logic    [2:0]                       ttt_free_valid;
  logic    [2:0]                       ttt_free_ready;
  pidx_t   [2:0]                       ttt_free_idx;

  isz_pool #(
      .T      (ttt_t),
      .DEPTH  (POOL_DEPTH),
      .NGROUP (TTT_GROUPS),
      .GROUP_W(TTT_GW),
      .NPORT  (4),
      .NFREE  (3)
  ) u_ttt_pool (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .init_done  (ttt_init_done),
      .alloc_valid(ttt_pool_valid),
      .alloc_ready(ttt_pool_ready),
      .alloc_idx  (ttt_pool_idx),
      .free_valid (ttt_free_valid),
      .free_ready (ttt_free_ready),
      .free_idx   (ttt_free_idx),
      .level      (ttt_pool_level),
      .req_valid  (ttt_req_valid),
      .req_ready  (ttt_req_ready),
      .req_write  (ttt_req_write),
      .req_idx    (ttt_req_idx),
      .req_mask   (ttt_req_mask),
      .req_wdata  (ttt_req_wdata),
      .rsp_valid  (ttt_rsp_valid),
      .rsp_rdata  (ttt_rsp_rdata)
  );

  // Tag each TTT allocation with the entry's own generation
  isz_pool_tag #(
      .DEPTH(POOL_DEPTH)
  ) u_ttt_tag (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .init_done  (ttt_tag_init_done),
      .pool_valid (ttt_pool_valid),
      .pool_ready (ttt_pool_ready),
      .pool_idx   (ttt_pool_idx),
      .pool_level (ttt_pool_level),
      .alloc_valid(ttt_alloc_valid),
      .alloc_ready(ttt_alloc_ready),
      .alloc_idx  (ttt_alloc_idx),
      .alloc_tag  (ttt_alloc_tag),
      .level      (ttt_level)
  );

  // Timer requests: 0 receive, 1 loss recovery, 2 txn, 3 scheduler
  logic      [NUM_ARM-1:0] arm_valid;
  logic      [NUM_ARM-1:0] arm_ready;
  arm_t      [NUM_ARM-1:0] arm;
  order_t                  arm_order;
  logic                    wheel_arm_valid;
  logic                    wheel_arm_ready;
  timer_id_t               wheel_arm_id;
  logic                    wheel_arm_cancel;
  time_t                   wheel_arm_deadline;
  logic                    fire_valid;
  logic                    fire_ready;
  timer_id_t               fire_id;
  conn_t                   fire_conn;
  timer_kind_e             fire_kind;

  // Merge the requests in the order they were queued
  isz_timer_wheel_order #(
      .N(NUM_ARM)
  ) u_arm_order (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .order       (arm_order),
      .req_valid   (arm_valid),
      .req_ready   (arm_ready),
      .req         (arm),
      .arm_valid   (wheel_arm_valid),
      .arm_ready   (wheel_arm_ready),
      .arm_id      (wheel_arm_id),
      .arm_cancel  (wheel_arm_cancel),
      .arm_deadline(wheel_arm_deadline)
  );

  isz_timer_wheel #(
      .CFG(CFG)
  ) u_timer_wheel (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .init_done   (wheel_init_done),
      .now         (now_ns),
      .arm_valid   (wheel_arm_valid),
      .arm_ready   (wheel_arm_ready),
      .arm_id      (wheel_arm_id),
      .arm_cancel  (wheel_arm_cancel),
      .arm_deadline(wheel_arm_deadline),
      .fire_valid  (fire_valid),
      .fire_ready  (fire_ready),
      .fire_id     (fire_id)
  );

  // Route fires by kind
  logic   loss_fire_valid;
  logic   loss_fire_ready;
  logic   txn_fire_valid;
  logic   txn_fire_ready;
  logic   ack_fire_ready;

  assign fire_conn       = fire_id[TIMER_ID_W-1:TKIND_W];
  assign fire_kind       = timer_kind_e'(fire_id[TKIND_W-1:0]);
  assign loss_fire_valid = fire_valid && (fire_kind == TK_RETX);
  assign txn_fire_valid  = fire_valid && ((fire_kind == TK_RNR) || (fire_kind == TK_RECLAIM));

  always_comb begin
    case (fire_kind)
      TK_RETX: fire_ready = loss_fire_ready;
      TK_ACK:  fire_ready = ack_fire_ready;
      default: fire_ready = txn_fire_ready;
    endcase
  end

  // Scheduler wakes: 0 receive, 1 txn, 2 loss recovery, 3 ACK timer
  logic  [3:0] wake_valid;
  logic  [3:0] wake_ready;
  wake_t [3:0] wake;

  assign wake_valid[3]     = fire_valid && (fire_kind == TK_ACK);
  assign wake[3].conn      = fire_conn;
  assign wake[3].ack       = 1'b1;
  assign ack_fire_ready    = wake_ready[3];

  // Rate-update engine and its inputs: receive events and retriggers
  logic                      rx_rue_valid;
  logic                      rx_rue_ready;
  isz_rue_pkg::rue_evt_t     rx_rue_evt;
  logic                      retrig_valid;
  logic                      retrig_ready;
  isz_rue_pkg::rue_evt_t     retrig_evt;
  logic                      rue_evt_valid;
  logic                      rue_evt_ready;
  isz_rue_pkg::rue_evt_t     rue_evt;
  logic                      rue_res_valid;
  isz_rue_pkg::rue_res_t     rue_res;

  logic                      rate_room;
  logic                      rate_stale;

  // Give retriggers priority because they are rare and hold no lock. Hold both
  // back while the rate port could not take every result already in the engine.
  assign rue_evt_valid = (rx_rue_valid || retrig_valid) && rate_room;
  assign rue_evt       = retrig_valid ? retrig_evt : rx_rue_evt;
  assign retrig_ready  = rue_evt_ready && rate_room;
  assign rx_rue_ready  = rue_evt_ready && rate_room && !retrig_valid;

  isz_rue u_rue (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .params   (rue_params),
      .evt_valid(rue_evt_valid),
      .evt_ready(rue_evt_ready),
      .evt      (rue_evt),
      .res_valid(rue_res_valid),
      .res      (rue_res)
  );

  isz_rue_pkg::rate_view_t   rate_rel_ctx;

  isz_rate_port u_rate_port (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .res_valid   (rue_res_valid),
      .res         (rue_res),
      .room        (rate_room),
      .acq_valid   (acq_valid[PORT_RATE]),
      .acq_ready   (acq_ready[PORT_RATE]),
      .acq_conn    (acq_conn[PORT_RATE]),
      .gnt_valid   (gnt_valid[PORT_RATE]),
      .gnt_conn    (gnt_conn[PORT_RATE]),
      .gnt_ctx     (isz_rue_pkg::rate_view(gnt_ctx[PORT_RATE])),
      .rel_valid   (rel_valid[PORT_RATE]),
      .rel_conn    (rel_conn[PORT_RATE]),
      .rel_mask    (rel_mask[PORT_RATE]),
      .rel_ctx     (rate_rel_ctx),
      .retrig_valid(retrig_valid),
      .retrig_ready(retrig_ready),
      .retrig_evt  (retrig_evt),
      .stale       (rate_stale)
  );

  assign rel_ctx[PORT_RATE] = isz_rue_pkg::rate_ctx(rate_rel_ctx);

  // Inter-unit streams
  logic        rxd_valid;
  dlv_t        rxd;
  logic        rxd_credit;
  logic        rxc_valid;
  cpl_t        rxc;
  logic        rxc_credit;
  logic        held_valid;
  logic        held_ready;
  conn_t       held_conn;
  logic        fu_valid;
  logic        fu_ready;
  conn_t       fu_conn;
  isz_loss_pkg::fu_note_t fu_note;
  logic        cw_req_valid;
  logic        cw_req_ready;
  conn_t       cw_req_conn;
  ctx_t        cw_req_ctx;
  logic        cw_rsp_valid;
  ctx_txn_t    cw_rsp_txn;
  logic        cw_rsp_more;
  logic        teardown_valid;
  logic        teardown_ready;
  conn_t       teardown_conn;
  logic        setup_valid;
  conn_t       setup_conn;
  gen_t        setup_gen;

  logic        reclaim_valid;
  logic        reclaim_ready;
  conn_t       reclaim_conn;

  // Counters and error-queue entries
  cnt_evt_t                   rx_cnt;
  cnt_evt_t                   tx_cnt;
  cnt_evt_t                   txn_cnt;
  cnt_evt_t                   loss_cnt;
  cnt_evt_t                   cnt;
  logic        [NUM_ERRQ-1:0] errq_valid;
  errq_entry_t [NUM_ERRQ-1:0] errq;

  // Count stale fires of loss recovery and the transaction sublayer in one cycle over two
  // cycles. The carry is bounded, because the wheel fires at most once a cycle.
  localparam int STALE_CARRY_W = 4;

  logic [STALE_CARRY_W-1:0] stale_timer_carry;
  logic [STALE_CARRY_W-1:0] stale_timer_sum;

  assign stale_timer_sum = stale_timer_carry + STALE_CARRY_W'(txn_cnt[CNT_STALE_TIMER]) +
      STALE_CARRY_W'(loss_cnt[CNT_STALE_TIMER]);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) stale_timer_carry <= '0;
    else stale_timer_carry <= stale_timer_sum - STALE_CARRY_W'(stale_timer_sum != '0);
  end

  always_comb begin
    cnt                  = rx_cnt | tx_cnt | txn_cnt | loss_cnt;
    cnt[CNT_STALE_RATE]  = rate_stale;
    cnt[CNT_STALE_TIMER] = stale_timer_sum != '0;
  end

  // Transaction sublayer, on its own context views
  isz_txn_pkg::ulp_view_t  txn_gnt_view;
  isz_txn_pkg::ulp_view_t  txn_rel_view;
  isz_txn_pkg::walk_view_t txn_walk_view;

  assign txn_gnt_view      = isz_txn_pkg::ulp_view(gnt_ctx[PORT_ULP]);
  assign rel_ctx[PORT_ULP] = isz_txn_pkg::ulp_expand(txn_rel_view);
  assign txn_walk_view     = isz_txn_pkg::walk_view(cw_req_ctx);

  isz_txn #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .dlv_t(dlv_t),
      .cpl_t(cpl_t)
  ) u_txn (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (init_done),
      .now            (now_ns),
      .params         (params),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp            (rsp),
      .dlv_valid      (dlv_valid),
      .dlv_ready      (dlv_ready),
      .dlv            (dlv),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl            (cpl),
      .pull_credit    (pull_credit),
      .rxd_valid      (rxd_valid),
      .rxd            (rxd),
      .rxd_credit     (rxd_credit),
      .rxc_valid      (rxc_valid),
      .rxc            (rxc),
      .rxc_credit     (rxc_credit),
      .held_valid     (held_valid),
      .held_ready     (held_ready),
      .held_conn      (held_conn),
      .teardown_valid (teardown_valid),
      .teardown_ready (teardown_ready),
      .teardown_conn  (teardown_conn),
      .reclaim_valid  (reclaim_valid),
      .reclaim_ready  (reclaim_ready),
      .reclaim_conn   (reclaim_conn),
      .cw_req_valid   (cw_req_valid),
      .cw_req_ready   (cw_req_ready),
      .cw_req_conn    (cw_req_conn),
      .cw_req_ctx     (txn_walk_view),
      .cw_rsp_valid   (cw_rsp_valid),
      .cw_rsp_txn     (cw_rsp_txn),
      .cw_rsp_more    (cw_rsp_more),
      .acq_valid      (acq_valid[PORT_ULP]),
      .acq_ready      (acq_ready[PORT_ULP]),
      .acq_conn       (acq_conn[PORT_ULP]),
      .gnt_valid      (gnt_valid[PORT_ULP]),
      .gnt_conn       (gnt_conn[PORT_ULP]),
      .gnt_ctx        (txn_gnt_view),
      .rel_valid      (rel_valid[PORT_ULP]),
      .rel_conn       (rel_conn[PORT_ULP]),
      .rel_mask       (rel_mask[PORT_ULP]),
      .rel_ctx        (txn_rel_view),
      .itt_alloc_valid(itt_alloc_valid),
      .itt_alloc_ready(itt_alloc_ready),
      .itt_alloc_idx  (itt_alloc_idx),
      .itt_level      (itt_level),
      .itt_req_valid  (itt_req_valid[0]),
      .itt_req_ready  (itt_req_ready[0]),
      .itt_req_write  (itt_req_write[0]),
      .itt_req_idx    (itt_req_idx[0]),
      .itt_req_mask   (itt_req_mask[0]),
      .itt_req_wdata  (itt_req_wdata[0]),
      .itt_rsp_valid  (itt_rsp_valid[0]),
      .itt_rsp_rdata  (itt_rsp_rdata[0]),
      .itw_req_valid  (itt_req_valid[1]),
      .itw_req_ready  (itt_req_ready[1]),
      .itw_req_write  (itt_req_write[1]),
      .itw_req_idx    (itt_req_idx[1]),
      .itw_req_mask   (itt_req_mask[1]),
      .itw_req_wdata  (itt_req_wdata[1]),
      .itw_rsp_valid  (itt_rsp_valid[1]),
      .itw_rsp_rdata  (itt_rsp_rdata[1]),
      .itt_free_valid (itt_free_valid),
      .itt_free_ready (itt_free_ready),
      .itt_free_idx   (itt_free_idx),
      .ttt_req_valid  (ttt_req_valid[1]),
      .ttt_req_ready  (ttt_req_ready[1]),
      .ttt_req_write  (ttt_req_write[1]),
      .ttt_req_idx    (ttt_req_idx[1]),
      .ttt_req_mask   (ttt_req_mask[1]),
      .ttt_req_wdata  (ttt_req_wdata[1]),
      .ttt_rsp_valid  (ttt_rsp_valid[1]),
      .ttt_rsp_rdata  (ttt_rsp_rdata[1]),
      .ttt_free_valid (ttt_free_valid[0]),
      .ttt_free_ready (ttt_free_ready[0]),
      .ttt_free_idx   (ttt_free_idx[0]),
      .desc_req_valid (desc_req_valid[2]),
      .desc_req_ready (desc_req_ready[2]),
      .desc_req_write (desc_req_write[2]),
      .desc_req_idx   (desc_req_idx[2]),
      .desc_req_mask  (desc_req_mask[2]),
      .desc_req_wdata (desc_req_wdata[2]),
      .desc_rsp_valid (desc_rsp_valid[2]),
      .desc_rsp_rdata (desc_rsp_rdata[2]),
      .desc_free_valid(desc_free_valid[1]),
      .desc_free_ready(desc_free_ready[1]),
      .desc_free_idx  (desc_free_idx[1]),
      .order          (arm_order),
      .arm_valid      (arm_valid[2]),
      .arm_ready      (arm_ready[2]),
      .arm            (arm[2]),
      .fire_valid     (txn_fire_valid),
      .fire_ready     (txn_fire_ready),
      .fire_conn      (fire_conn),
      .fire_kind      (fire_kind),
      .wake_valid     (wake_valid[1]),
      .wake_ready     (wake_ready[1]),
      .wake           (wake[1]),
      .cnt            (txn_cnt),
      .errq_valid     (errq_valid[2]),
      .errq           (errq[2])
  );

  // Receive processor
  nack_end_t [NACK_ENDS-1:0] nack_ends;

  isz_rx_proc #(
      .CFG  (CFG),
      .dlv_t(dlv_t),
      .cpl_t(cpl_t)
  ) u_rx_proc (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done      (init_done),
      .rx_init_done   (rx_init_done),
      .now            (now_ns),
      .params         (params),
      .rx_tvalid      (rx_tvalid),
      .rx_tready      (rx_tready),
      .rx_tdata       (rx_tdata),
      .rx_tlast       (rx_tlast),
      .rx_tuser       (rx_tuser),
      .acq_valid      (acq_valid[PORT_RX]),
      .acq_ready      (acq_ready[PORT_RX]),
      .acq_conn       (acq_conn[PORT_RX]),
      .gnt_valid      (gnt_valid[PORT_RX]),
      .gnt_conn       (gnt_conn[PORT_RX]),
      .gnt_ctx        (gnt_ctx[PORT_RX]),
      .rel_valid      (rel_valid[PORT_RX]),
      .rel_conn       (rel_conn[PORT_RX]),
      .rel_mask       (rel_mask[PORT_RX]),
      .rel_ctx        (rel_ctx[PORT_RX]),
      .rxd_valid      (rxd_valid),
      .rxd            (rxd),
      .rxd_credit     (rxd_credit),
      .rxc_valid      (rxc_valid),
      .rxc            (rxc),
      .rxc_credit     (rxc_credit),
      .held_valid     (held_valid),
      .held_ready     (held_ready),
      .held_conn      (held_conn),
      .fu_valid       (fu_valid),
      .fu_ready       (fu_ready),
      .fu_conn        (fu_conn),
      .fu_note        (fu_note),
      .rue_valid      (rx_rue_valid),
      .rue_ready      (rx_rue_ready),
      .rue_evt        (rx_rue_evt),
      .wake_valid     (wake_valid[0]),
      .wake_ready     (wake_ready[0]),
      .wake           (wake[0]),
      .order          (arm_order),
      .arm_valid      (arm_valid[0]),
      .arm_ready      (arm_ready[0]),
      .arm            (arm[0]),
      .ttt_alloc_valid(ttt_alloc_valid),
      .ttt_alloc_ready(ttt_alloc_ready),
      .ttt_alloc_idx  (ttt_alloc_idx),
      .ttt_alloc_tag  (ttt_alloc_tag),
      .ttt_level      (ttt_level),
      .ttt_req_valid  (ttt_req_valid[0]),
      .ttt_req_ready  (ttt_req_ready[0]),
      .ttt_req_write  (ttt_req_write[0]),
      .ttt_req_idx    (ttt_req_idx[0]),
      .ttt_req_mask   (ttt_req_mask[0]),
      .ttt_req_wdata  (ttt_req_wdata[0]),
      .ttt_rsp_valid  (ttt_rsp_valid[0]),
      .ttt_rsp_rdata  (ttt_rsp_rdata[0]),
      .itt_req_valid  (itt_req_valid[3]),
      .itt_req_ready  (itt_req_ready[3]),
      .itt_req_write  (itt_req_write[3]),
      .itt_req_idx    (itt_req_idx[3]),
      .itt_req_mask   (itt_req_mask[3]),
      .itt_req_wdata  (itt_req_wdata[3]),
      .itt_rsp_valid  (itt_rsp_valid[3]),
      .itt_rsp_rdata  (itt_rsp_rdata[3]),
      .itw_req_valid  (itt_req_valid[5]),
      .itw_req_ready  (itt_req_ready[5]),
      .itw_req_write  (itt_req_write[5]),
      .itw_req_idx    (itt_req_idx[5]),
      .itw_req_mask   (itt_req_mask[5]),
      .itw_req_wdata  (itt_req_wdata[5]),
      .ttt_free_valid (ttt_free_valid[2]),
      .ttt_free_ready (ttt_free_ready[2]),
      .ttt_free_idx   (ttt_free_idx[2]),
      .nack_ends      (nack_ends),
      .cnt            (rx_cnt),
      .errq_valid     (errq_valid[0]),
      .errq           (errq[0])
  );

  // Loss recovery
  isz_loss_pkg::timer_view_t timer_rel_ctx;
  isz_loss_pkg::timer_view_t timer_cw_ctx;

  isz_loss #(
      .CFG(CFG)
  ) u_loss (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .init_done     (init_done),
      .now           (now_ns),
      .params        (params),
      .fu_valid      (fu_valid),
      .fu_ready      (fu_ready),
      .fu_conn       (fu_conn),
      .fu_note       (fu_note),
      .fire_valid    (loss_fire_valid),
      .fire_ready    (loss_fire_ready),
      .fire_conn     (fire_conn),
      .order         (arm_order),
      .arm_valid     (arm_valid[1]),
      .arm_ready     (arm_ready[1]),
      .arm           (arm[1]),
      .acq_valid     (acq_valid[PORT_TIMER]),
      .acq_ready     (acq_ready[PORT_TIMER]),
      .acq_conn      (acq_conn[PORT_TIMER]),
      .gnt_valid     (gnt_valid[PORT_TIMER]),
      .gnt_conn      (gnt_conn[PORT_TIMER]),
      .gnt_ctx       (isz_loss_pkg::timer_view(gnt_ctx[PORT_TIMER])),
      .rel_valid     (rel_valid[PORT_TIMER]),
      .rel_conn      (rel_conn[PORT_TIMER]),
      .rel_mask      (rel_mask[PORT_TIMER]),
      .rel_ctx       (timer_rel_ctx),
      .desc_req_valid(desc_req_valid[1]),
      .desc_req_ready(desc_req_ready[1]),
      .desc_req_write(desc_req_write[1]),
      .desc_req_idx  (desc_req_idx[1]),
      .desc_req_mask (desc_req_mask[1]),
      .desc_req_wdata(desc_req_wdata[1]),
      .desc_rsp_valid(desc_rsp_valid[1]),
      .desc_rsp_rdata(desc_rsp_rdata[1]),
      .desc_free_valid(desc_free_valid[0]),
      .desc_free_ready(desc_free_ready[0]),
      .desc_free_idx (desc_free_idx[0]),
      .itt_req_valid (itt_req_valid[4]),
      .itt_req_ready (itt_req_ready[4]),
      .itt_req_write (itt_req_write[4]),
      .itt_req_idx   (itt_req_idx[4]),
      .itt_req_mask  (itt_req_mask[4]),
      .itt_req_wdata (itt_req_wdata[4]),
      .itt_rsp_valid (itt_rsp_valid[4]),
      .itt_rsp_rdata (itt_rsp_rdata[4]),
      .ttt_req_valid (ttt_req_valid[3]),
      .ttt_req_ready (ttt_req_ready[3]),
      .ttt_req_write (ttt_req_write[3]),
      .ttt_req_idx   (ttt_req_idx[3]),
      .ttt_req_mask  (ttt_req_mask[3]),
      .ttt_req_wdata (ttt_req_wdata[3]),
      .ttt_rsp_valid (ttt_rsp_valid[3]),
      .ttt_rsp_rdata (ttt_rsp_rdata[3]),
      .ttt_free_valid(ttt_free_valid[1]),
      .ttt_free_ready(ttt_free_ready[1]),
      .ttt_free_idx  (ttt_free_idx[1]),
      .cw_req_valid  (cw_req_valid),
      .cw_req_ready  (cw_req_ready),
      .cw_req_conn   (cw_req_conn),
      .cw_req_ctx    (timer_cw_ctx),
      .cw_rsp_valid  (cw_rsp_valid),
      .cw_rsp_txn    (cw_rsp_txn),
      .cw_rsp_more   (cw_rsp_more),
      .wake_valid    (wake_valid[2]),
      .wake_ready    (wake_ready[2]),
      .wake          (wake[2]),
      .reclaim_valid (reclaim_valid),
      .reclaim_ready (reclaim_ready),
      .reclaim_conn  (reclaim_conn),
      .cnt           (loss_cnt),
      .errq_valid    (errq_valid[1]),
      .errq          (errq[1])
  );

  assign rel_ctx[PORT_TIMER] = isz_loss_pkg::timer_ctx(timer_rel_ctx);
  assign cw_req_ctx          = isz_loss_pkg::timer_ctx(timer_cw_ctx);

  // Transmit scheduler
  isz_tx_sched #(
      .CFG     (CFG),
      .MAX_HELD(CTX_HELD)
  ) u_tx_sched (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done       (init_done),
      .tx_init_done    (tx_init_done),
      .now             (now_ns),
      .params          (params),
      .setup_valid     (setup_valid),
      .setup_conn      (setup_conn),
      .setup_gen       (setup_gen),
      .wake_valid      (wake_valid),
      .wake_ready      (wake_ready),
      .wake            (wake),
      .res_valid       (rue_res_valid),
      .res             (rue_res),
      .acq_valid       (acq_valid[PORT_TX]),
      .acq_ready       (acq_ready[PORT_TX]),
      .acq_conn        (acq_conn[PORT_TX]),
      .acq_slot        (acq_slot[PORT_TX]),
      .gnt_valid       (gnt_valid[PORT_TX]),
      .gnt_conn        (gnt_conn[PORT_TX]),
      .gnt_slot        (gnt_slot[PORT_TX]),
      .gnt_ctx         (gnt_ctx[PORT_TX]),
      .rel_valid       (rel_valid[PORT_TX]),
      .rel_conn        (rel_conn[PORT_TX]),
      .rel_mask        (rel_mask[PORT_TX]),
      .rel_ctx         (rel_ctx[PORT_TX]),
      .desc_alloc_valid(desc_alloc_valid),
      .desc_alloc_ready(desc_alloc_ready),
      .desc_alloc_idx  (desc_alloc_idx),
      .desc_level      (desc_level),
      .desc_req_valid  (desc_req_valid[0]),
      .desc_req_ready  (desc_req_ready[0]),
      .desc_req_write  (desc_req_write[0]),
      .desc_req_idx    (desc_req_idx[0]),
      .desc_req_mask   (desc_req_mask[0]),
      .desc_req_wdata  (desc_req_wdata[0]),
      .desc_rsp_valid  (desc_rsp_valid[0]),
      .desc_rsp_rdata  (desc_rsp_rdata[0]),
      .itt_req_valid   (itt_req_valid[2]),
      .itt_req_ready   (itt_req_ready[2]),
      .itt_req_write   (itt_req_write[2]),
      .itt_req_idx     (itt_req_idx[2]),
      .itt_req_mask    (itt_req_mask[2]),
      .itt_req_wdata   (itt_req_wdata[2]),
      .itt_rsp_valid   (itt_rsp_valid[2]),
      .itt_rsp_rdata   (itt_rsp_rdata[2]),
      .ttt_req_valid   (ttt_req_valid[2]),
      .ttt_req_ready   (ttt_req_ready[2]),
      .ttt_req_write   (ttt_req_write[2]),
      .ttt_req_idx     (ttt_req_idx[2]),
      .ttt_req_mask    (ttt_req_mask[2]),
      .ttt_req_wdata   (ttt_req_wdata[2]),
      .ttt_rsp_valid   (ttt_rsp_valid[2]),
      .ttt_rsp_rdata   (ttt_rsp_rdata[2]),
      .order           (arm_order),
      .arm_valid       (arm_valid[3]),
      .arm_ready       (arm_ready[3]),
      .arm             (arm[3]),
      .tx_tvalid       (tx_tvalid),
      .tx_tready       (tx_tready),
      .tx_tdata        (tx_tdata),
      .tx_tlast        (tx_tlast),
      .tx_tuser        (tx_tuser),
      .nack_ends       (nack_ends),
      .cnt             (tx_cnt),
      .errq_valid      (errq_valid[3]),
      .errq            (errq[3])
  );


  // Registers, error queue and connection commands
  isz_regs #(
      .CFG     (CFG),
      .NUM_ERRQ(NUM_ERRQ)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .init_done     (init_done),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .params        (params),
      .rue_params    (rue_params),
      .acq_valid     (acq_valid[PORT_CFG]),
      .acq_ready     (acq_ready[PORT_CFG]),
      .acq_conn      (acq_conn[PORT_CFG]),
      .gnt_valid     (gnt_valid[PORT_CFG]),
      .gnt_conn      (gnt_conn[PORT_CFG]),
      .gnt_ctx       (gnt_ctx[PORT_CFG]),
      .rel_valid     (rel_valid[PORT_CFG]),
      .rel_conn      (rel_conn[PORT_CFG]),
      .rel_mask      (rel_mask[PORT_CFG]),
      .rel_ctx       (rel_ctx[PORT_CFG]),
      .teardown_valid(teardown_valid),
      .teardown_ready(teardown_ready),
      .teardown_conn (teardown_conn),
      .setup_valid   (setup_valid),
      .setup_conn    (setup_conn),
      .setup_gen     (setup_gen),
      .cnt           (cnt),
      .errq_valid    (errq_valid),
      .errq          (errq),
      .desc_level    (desc_level),
      .itt_level     (itt_level),
      .ttt_level     (ttt_level)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_req_in_init : assert property (@(posedge clk)
    disable iff (!rst_n || !rst_sync_n || !reset_seen)
    !init_done |-> !req_ready && !rsp_ready && !rx_tready);
  a_no_tx_in_init : assert property (@(posedge clk)
    disable iff (!rst_n || !rst_sync_n || !reset_seen)
    !init_done |-> !tx_tvalid && !dlv_valid && !cpl_valid);
  a_fire_routed : assert property (@(posedge clk)
    disable iff (!rst_n || !rst_sync_n || !reset_seen)
    fire_valid |-> $onehot({loss_fire_valid, txn_fire_valid, wake_valid[3]}));
  a_stale_carry_bounded : assert property (@(posedge clk)
    disable iff (!rst_n || !rst_sync_n || !reset_seen)
    stale_timer_carry != '1);
`endif

endmodule
