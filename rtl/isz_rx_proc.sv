// Receive processor

module isz_rx_proc #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type dlv_t = isz_pkg::ulp_dlv_t,
    parameter type cpl_t = isz_pkg::ulp_cpl_t,
    parameter int CREDITS = 16
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    output logic                                             rx_init_done,
    input  isz_pkg::time_t                                   now,
    input  isz_pkg::params_t                                 params,
    // Received headers
    input  logic                                             rx_tvalid,
    output logic                                             rx_tready,
    input  logic                   [                  255:0] rx_tdata,
    input  logic                                             rx_tlast,
    input  logic                   [                   63:0] rx_tuser,
    // Context port
    output logic                                             acq_valid,
    input  logic                                             acq_ready,
    output isz_pkg::conn_t                                   acq_conn,
    input  logic                                             gnt_valid,
    input  isz_pkg::conn_t                                   gnt_conn,
    input  isz_pkg::ctx_t                                    gnt_ctx,
    output logic                                             rel_valid,
    output isz_pkg::conn_t                                   rel_conn,
    output isz_pkg::seg_mask_t                               rel_mask,
    output isz_pkg::ctx_t                                    rel_ctx,
    // Deliveries and completions
    output logic                                             rxd_valid,
    output dlv_t                                             rxd,
    input  logic                                             rxd_credit,
    output logic                                             rxc_valid,
    output cpl_t                                             rxc,
    input  logic                                             rxc_credit,
    // Held-list walk requests
    output logic                                             held_valid,
    input  logic                                             held_ready,
    output isz_pkg::conn_t                                   held_conn,
    // ACK follow-ups
    output logic                                             fu_valid,
    input  logic                                             fu_ready,
    output isz_pkg::conn_t                                   fu_conn,
    output isz_loss_pkg::fu_note_t                           fu_note,
    // Rate events
    output logic                                             rue_valid,
    input  logic                                             rue_ready,
    output isz_rue_pkg::rue_evt_t                            rue_evt,
    // Scheduler wakes
    output logic                                             wake_valid,
    input  logic                                             wake_ready,
    output isz_pkg::wake_t                                   wake,
    // Timer requests
    input  isz_pkg::order_t                                  order,
    output logic                                             arm_valid,
    input  logic                                             arm_ready,
    output isz_pkg::arm_t                                    arm,
    // TTT pool
    input  logic                                             ttt_alloc_valid,
    output logic                                             ttt_alloc_ready,
    input  isz_pkg::pidx_t                                   ttt_alloc_idx,
    input  isz_pkg::atag_t                                   ttt_alloc_tag,
    input  logic                   [      isz_pkg::POOL_W:0] ttt_level,
    output logic                                             ttt_req_valid,
    input  logic                                             ttt_req_ready,
    output logic                                             ttt_req_write,
    output isz_pkg::pidx_t                                   ttt_req_idx,
    output logic                   [isz_pkg::TTT_GROUPS-1:0] ttt_req_mask,
    output isz_pkg::ttt_t                                    ttt_req_wdata,
    input  logic                                             ttt_rsp_valid,
    input  isz_pkg::ttt_t                                    ttt_rsp_rdata,
    output logic                                             ttt_free_valid,
    input  logic                                             ttt_free_ready,
    output isz_pkg::pidx_t                                   ttt_free_idx,
    // ITT pool
    output logic                                             itt_req_valid,
    input  logic                                             itt_req_ready,
    output logic                                             itt_req_write,
    output isz_pkg::pidx_t                                   itt_req_idx,
    output logic                   [isz_pkg::ITT_GROUPS-1:0] itt_req_mask,
    output isz_pkg::itt_t                                    itt_req_wdata,
    input  logic                                             itt_rsp_valid,
    input  isz_pkg::itt_t                                    itt_rsp_rdata,
    // ITT pool, writes
    output logic                                             itw_req_valid,
    input  logic                                             itw_req_ready,
    output logic                                             itw_req_write,
    output isz_pkg::pidx_t                                   itw_req_idx,
    output logic                   [isz_pkg::ITT_GROUPS-1:0] itw_req_mask,
    output isz_pkg::itt_t                                    itw_req_wdata,
    // Ending NACKs taken and not yet decided, for the scheduler
    output isz_pkg::nack_end_t     [      isz_pkg::NACK_ENDS-1:0] nack_ends,
    // Counters and error queue
    output isz_pkg::cnt_evt_t                                cnt,
    output logic                                             errq_valid,
    output isz_pkg::errq_entry_t                             errq
);

  import isz_pkg::*;
  import isz_rx_pkg::*;
  import isz_loss_pkg::*;

  localparam int POOL_DEPTH = pool_entries(CFG);
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PENDING = 8;
  localparam int EVENT_W = $clog2(PENDING + SLOTS);
  localparam int OUT_DEPTH = SLOTS + 2;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  // Queues in RAM take every value of their pointers, because the read address is checked from
  // the first cycle. The reservations keep them at OUT_DEPTH or below.
  localparam int OUT_RAM_DEPTH = 16;
  localparam int OUT_RAM_LEVEL_W = $clog2(OUT_RAM_DEPTH + 1);
  localparam int RESERVE_W = $clog2(CREDITS + 1) + 1;
  localparam int CONN_BITS = $clog2(CFG.conns);
  localparam int DATA_MAP_DEPTH = CFG.conns * DATA_WIN;
  localparam int REQ_MAP_DEPTH = CFG.conns * REQ_WIN;
  localparam int DATA_MAP_W = $clog2(DATA_MAP_DEPTH);
  localparam int REQ_MAP_W = $clog2(REQ_MAP_DEPTH);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [EVENT_W-1:0] event_t;
  typedef logic [RESERVE_W-1:0] reserve_t;

  assign rx_init_done = 1'b1;

  // Intake
  rx_need_t room;
  logic     reserve_valid;
  rx_need_t reserve;
  logic     acq_allow;
  logic     evt_valid;
  logic     evt_ready;
  event_t   evt_slot;
  rx_key_t  a_key;
  logic     c_evt_re;
  event_t   c_evt_slot;
  rx_evt_t  c_evt;
  logic     evt_done;
  event_t   evt_done_slot;
  cnt_evt_t intake_cnt;

  isz_rx_intake #(
      .CFG     (CFG),
      .DEPTH   (PENDING),
      .ACQUIRED(SLOTS)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .now          (now),
      .params       (params),
      .rx_tvalid    (rx_tvalid),
      .rx_tready    (rx_tready),
      .rx_tdata     (rx_tdata),
      .rx_tlast     (rx_tlast),
      .rx_tuser     (rx_tuser),
      .room         (room),
      .reserve_valid(reserve_valid),
      .reserve      (reserve),
      .acq_valid    (acq_valid),
      .acq_ready    (acq_ready),
      .acq_conn     (acq_conn),
      .acq_allow    (acq_allow),
      .evt_valid    (evt_valid),
      .evt_ready    (evt_ready),
      .evt_slot     (evt_slot),
      .evt_key      (a_key),
      .evt_re       (c_evt_re),
      .evt_read_slot(c_evt_slot),
      .evt          (c_evt),
      .done_valid   (evt_done),
      .done_slot    (evt_done_slot),
      .nack_ends    (nack_ends),
      .cnt          (intake_cnt)
  );

  // Pipeline registers
  logic                 a_valid;
  logic                 a_go;
  logic                 b_valid;
  logic                 b_go;
  pkt_type_e            b_ptype;
  logic                 b_retry;
  rx_cls_t              b_cls;
  slot_t                b_slot;
  event_t               b_event;
  logic                 b_map_read;
  logic                 b_map_first;
  pidx_t                b_map_idx;
  logic      [    23:0] b_srtt;
  logic                 b_room;
  logic                 c_valid;
  logic                 c_go;
  rx_cls_t              c_cls;
  slot_t                c_slot;
  event_t               c_event;
  pidx_t                c_map_idx;
  logic                 d_valid;
  logic                 d_done;
  logic                 d_first;
  conn_t                d_conn;
  rx_need_t             d_need;
  // Stage D reads the writes and the view from d_act until the release, and the outputs and map
  // write from d_first_act in its first cycle only. The TTT allocation was taken in stage C.
  // verilator lint_off UNUSEDSIGNAL
  rx_act_t              d_act;
  rx_act_t              d_first_act;
  // verilator lint_on UNUSEDSIGNAL

  // Grant slots, filled in acquire order. Each granted view is written once to the slot RAMs
  // and read from them by stage A and stage C.
  logic     [SLOTS-1:0] slot_full;
  slot_t                grant_ptr;
  slot_t                a_slot;
  slot_t                a_slot_next;
  logic     [ SLOT_W:0] slots_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full  <= '0;
      grant_ptr  <= '0;
      a_slot     <= '0;
      slots_busy <= '0;
    end else begin
      if (gnt_valid) begin
        slot_full[grant_ptr] <= 1'b1;
        grant_ptr            <= grant_ptr + 1'b1;
      end
      if (c_go) slot_full[c_slot] <= 1'b0;
      a_slot     <= a_slot_next;
      slots_busy <= slots_busy + (SLOT_W + 1)'(acq_valid && acq_ready) - (SLOT_W + 1)'(c_go);
    end
  end

  assign acq_allow   = slots_busy < (SLOT_W + 1)'(SLOTS);
  assign a_slot_next = a_go ? a_slot + 1'b1 : a_slot;

  rx_place_t                    gnt_place;
  rx_place_t                    a_place;
  rx_place_t                    place_bypass;
  logic                         place_hit;
  logic [$bits(rx_place_t)-1:0] place_word;
  logic [    $bits(ctx_t)-1:0] c_view_word;

  assign gnt_place.rwin          = gnt_ctx.rwin;
  assign gnt_place.peer_rcv_base = gnt_ctx.peer.rcv_base;
  assign gnt_place.peer_ack_base = gnt_ctx.peer.ack_base;
  assign gnt_place.peer_req_base = gnt_ctx.peer.req_base;
  assign gnt_place.srtt          = gnt_ctx.snd.srtt;

  // Read the placing fields of the next slot of stage A on every cycle
  isz_ram_1r1w #(
      .DEPTH         (SLOTS),
      .WIDTH         ($bits(rx_place_t)),
      .MACRO_MIN_BITS(1024)
  ) u_slot_places (
      .clk  (clk),
      .re   (1'b1),
      .raddr(a_slot_next),
      .rdata(place_word),
      .we   (gnt_valid),
      .waddr(grant_ptr),
      .wdata(gnt_place)
  );

  // Pass a grant to the next slot of stage A, because the RAM returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) place_hit <= 1'b0;
    else place_hit <= gnt_valid && grant_ptr == a_slot_next;
  end

  always_ff @(posedge clk) begin
    if (gnt_valid) place_bypass <= gnt_place;
  end

  assign a_place = place_hit ? place_bypass : rx_place_t'(place_word);

  isz_ram_1r1w #(
      .DEPTH         (SLOTS),
      .WIDTH         ($bits(ctx_t)),
      .MACRO_MIN_BITS(1024)
  ) u_slot_views (
      .clk  (clk),
      .re   (b_go),
      .raddr(b_slot),
      .rdata(c_view_word),
      .we   (gnt_valid),
      .waddr(grant_ptr),
      .wdata(gnt_ctx)
  );

  assign a_valid   = evt_valid && slot_full[a_slot];
  assign evt_ready = a_go;

  // Place the packet in its window and start the pool reads
  rx_cls_t   a_cls;
  logic      a_map_read;
  logic      a_itt_issue;
  psn_t      ack_offset;
  psn_t      rcv_offset;
  psn_t      req_offset;
  logic      d_itt_busy;
  logic      d_ttt_busy;

  assign ack_offset = a_key.psn - a_place.rwin.ack_base;
  assign rcv_offset = a_key.psn - a_place.rwin.rcv_base;
  assign req_offset = a_key.psn - a_place.rwin.req_base;

  always_comb begin
    a_cls = '0;
    a_cls.req_window = a_key.ptype == PT_PULL_REQ || (a_key.ptype == PT_RESYNC && a_key.req_window);
    // A resync names the type of the packet it closes in its code
    a_cls.pull_resync = a_key.ptype == PT_RESYNC && !a_key.req_window &&
        a_key.code == code_t'(PT_PULL_DATA);
    if (a_cls.req_window) begin
      a_cls.below = req_offset[PSN_W-1];
      a_cls.over = !a_cls.below && req_offset[PSN_W-1:RWIN_W-1] != '0;
      a_cls.received = !a_cls.below && !a_cls.over &&
          a_place.rwin.req_bitmap[req_offset[RWIN_W-2:0]];
      a_cls.in_order = req_offset == '0;
      a_cls.rcv_offset = 7'(req_offset[RWIN_W-2:0]);
    end else begin
      a_cls.below = ack_offset[PSN_W-1];
      a_cls.over = !a_cls.below && ack_offset[PSN_W-1:DWIN_W-1] != '0;
      a_cls.received   = !a_cls.below && !a_cls.over &&
          (rcv_offset[PSN_W-1] || a_place.rwin.rcv_bitmap[rcv_offset[DWIN_W-2:0]]);
      a_cls.acked = !a_cls.below && !a_cls.over &&
          a_place.rwin.ack_bitmap[ack_offset[DWIN_W-2:0]];
      a_cls.in_order = rcv_offset == '0;
      a_cls.rcv_offset = rcv_offset[DWIN_W-2:0];
      a_cls.ack_offset = ack_offset[DWIN_W-2:0];
    end
    a_cls.itt_read = a_key.ptype == PT_PULL_DATA || a_cls.pull_resync ||
        (a_key.ptype == PT_NACK && (a_key.nack_kind == NK_RNR || a_key.nack_kind == NK_CIE));
    a_cls.itt_in_range = 32'(a_key.itt_idx) < POOL_DEPTH;
    a_cls.rcv_delta = a_key.rcv_base - a_place.peer_rcv_base;
    a_cls.ack_delta = a_key.ack_base - a_place.peer_ack_base;
    a_cls.req_delta = a_key.req_base - a_place.peer_req_base;
    a_cls.rtt_sample = a_key.rtt_partial - a_key.residence;
    a_cls.rnr_deadline = now + time_t'(a_key.delay_ns);
  end

  assign a_map_read = a_key.ptype == PT_PUSH || a_key.ptype == PT_PULL_REQ ||
      (a_key.ptype == PT_RESYNC && !a_cls.pull_resync);
  // Move on a registered room in stage B, so the read's valid never waits on a pool ready
  // through the stages behind it
  assign a_itt_issue = a_valid && b_room && a_cls.itt_read && a_cls.itt_in_range;
  assign a_go = a_valid && b_room && (!(a_cls.itt_read && a_cls.itt_in_range) || itt_req_ready);

  // PSN map, one RAM per window
  logic  [DATA_MAP_W-1:0] data_map_raddr;
  logic  [DATA_MAP_W-1:0] data_map_waddr;
  logic  [ REQ_MAP_W-1:0] req_map_raddr;
  logic  [ REQ_MAP_W-1:0] req_map_waddr;
  pidx_t                  data_map_rdata;
  pidx_t                  req_map_rdata;
  logic                   data_map_write;
  logic                   req_map_write;

  assign data_map_raddr = DATA_MAP_W'({a_key.conn[CONN_BITS-1:0], a_key.psn[DWIN_W-2:0]});
  assign req_map_raddr  = REQ_MAP_W'({a_key.conn[CONN_BITS-1:0], a_key.psn[RWIN_W-2:0]});
  assign data_map_waddr = DATA_MAP_W'({d_conn[CONN_BITS-1:0], d_first_act.map_psn[DWIN_W-2:0]});
  assign req_map_waddr  = REQ_MAP_W'({d_conn[CONN_BITS-1:0], d_first_act.map_psn[RWIN_W-2:0]});
  assign data_map_write = d_valid && d_first && d_first_act.map_write &&
      !d_first_act.map_req_window;
  assign req_map_write  = d_valid && d_first && d_first_act.map_write && d_first_act.map_req_window;

  isz_ram_1r1w #(
      .DEPTH(DATA_MAP_DEPTH),
      .WIDTH(POOL_W)
  ) u_data_map (
      .clk  (clk),
      .re   (a_go && a_map_read && !a_cls.req_window),
      .raddr(data_map_raddr),
      .rdata(data_map_rdata),
      .we   (data_map_write),
      .waddr(data_map_waddr),
      .wdata(d_first_act.map_idx)
  );

  isz_ram_1r1w #(
      .DEPTH(REQ_MAP_DEPTH),
      .WIDTH(POOL_W)
  ) u_req_map (
      .clk  (clk),
      .re   (a_go && a_map_read && a_cls.req_window),
      .raddr(req_map_raddr),
      .rdata(req_map_rdata),
      .we   (req_map_write),
      .waddr(req_map_waddr),
      .wdata(d_first_act.map_idx)
  );

  // Stage B keeps a spare place, filled only when its head stalls
  logic        b_load;
  logic        b_spare_valid;
  logic        b_spare_next;
  logic        b_spare_first;
  pkt_type_e   b_spare_ptype;
  logic        b_spare_retry;
  rx_cls_t     b_spare_cls;
  slot_t       b_spare_slot;
  event_t      b_spare_event;
  logic        b_spare_map_read;
  logic [23:0] b_spare_srtt;
  pidx_t       b_spare_map_idx;
  pidx_t       b_spare_map_current;

  assign b_load = !b_valid || b_go;
  assign b_spare_map_current = b_spare_first ?
      (b_spare_cls.req_window ? req_map_rdata : data_map_rdata) : b_spare_map_idx;

  always_comb begin
    b_spare_next = b_spare_valid;
    if (b_load) b_spare_next = 1'b0;
    else if (a_go) b_spare_next = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid       <= 1'b0;
      b_map_first   <= 1'b0;
      b_spare_valid <= 1'b0;
      b_spare_first <= 1'b0;
      b_room        <= 1'b0;
    end else begin
      if (b_load) b_valid <= b_spare_valid || a_go;
      b_map_first   <= b_load && !b_spare_valid && a_go;
      b_spare_valid <= b_spare_next;
      b_spare_first <= !b_load && a_go;
      b_room        <= init_done && !b_spare_next;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load && b_spare_valid) begin
      b_ptype    <= b_spare_ptype;
      b_retry    <= b_spare_retry;
      b_cls      <= b_spare_cls;
      b_slot     <= b_spare_slot;
      b_event    <= b_spare_event;
      b_map_read <= b_spare_map_read;
      b_srtt     <= b_spare_srtt;
    end else if (b_load && a_go) begin
      b_ptype    <= a_key.ptype;
      b_retry    <= a_key.retry;
      b_cls      <= a_cls;
      b_slot     <= a_slot;
      b_event    <= evt_slot;
      b_map_read <= a_map_read;
      b_srtt     <= a_place.srtt;
    end
    if (!b_load && a_go) begin
      b_spare_ptype    <= a_key.ptype;
      b_spare_retry    <= a_key.retry;
      b_spare_cls      <= a_cls;
      b_spare_slot     <= a_slot;
      b_spare_event    <= evt_slot;
      b_spare_map_read <= a_map_read;
      b_spare_srtt     <= a_place.srtt;
    end
    if (b_spare_first) b_spare_map_idx <= b_spare_map_current;
  end

  // Follow the PSN map to the TTT entry
  pidx_t            b_map_current;
  logic             b_ttt_need;
  logic             b_ttt_issue;
  logic             c_free;
  rx_cls_t          b_cls_out;
  logic      [23:0] b_sample;

  assign b_map_current = b_map_first ? (b_cls.req_window ? req_map_rdata : data_map_rdata) :
      b_map_idx;

  always_ff @(posedge clk) begin
    if (b_load && b_spare_valid) b_map_idx <= b_spare_map_current;
    else if (b_map_first) b_map_idx <= b_map_current;
  end
  // A pull request's entry outlives its place in the window, because the request base moves on
  // receipt. A resync below that base still looks the entry up.
  assign b_ttt_need = b_map_read && 32'(b_map_current) < POOL_DEPTH &&
      ((b_ptype == PT_PUSH && b_retry && b_cls.received) ||
       (b_ptype == PT_RESYNC && !b_cls.pull_resync &&
        (b_cls.req_window ? b_cls.received || b_cls.below : b_cls.received && !b_cls.acked)));
  assign b_ttt_issue = b_valid && !c_valid && b_ttt_need && !d_ttt_busy;
  assign b_go = b_valid && c_free && (!b_ttt_need || (b_ttt_issue && ttt_req_ready));

  assign b_sample = b_cls.rtt_sample[31] ? '0 :
      (b_cls.rtt_sample[31:24] != '0 ? 24'hff_ffff : b_cls.rtt_sample[23:0]);

  always_comb begin
    b_cls_out            = b_cls;
    b_cls_out.ttt_read   = b_ttt_need;
    b_cls_out.srtt_delta = {1'b0, b_sample} - {1'b0, b_srtt};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid <= 1'b0;
    else if (b_go) c_valid <= 1'b1;
    else if (c_go) c_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (b_go) begin
      c_cls     <= b_cls_out;
      c_slot    <= b_slot;
      c_event   <= b_event;
      c_map_idx <= b_map_current;
    end
  end

  // Read the event and its view for stage C, and give the event place back as it leaves
  assign c_evt_re      = b_go;
  assign c_evt_slot    = b_event;
  assign evt_done      = c_go;
  assign evt_done_slot = c_event;

  // Pool responses in request order
  logic       itt_rsp_ready;
  logic       itt_rsp_held;
  itt_t       itt_rsp;
  logic       ttt_rsp_ready;
  logic       ttt_rsp_held;
  ttt_t       ttt_rsp;
  logic [2:0] itt_rsp_level;
  logic [2:0] ttt_rsp_level;
  logic       c_itt_need;
  logic       c_ttt_need;

  // Take an ITT response straight from the pool when none waits before it, which saves the
  // cycle through the queue on every pull data
  logic itt_rsp_queued;
  itt_t itt_rsp_queue_data;
  logic itt_rsp_direct;

  assign itt_rsp_direct = itt_rsp_valid && !itt_rsp_queued && c_go && c_itt_need;
  assign itt_rsp_held   = itt_rsp_queued || itt_rsp_valid;
  assign itt_rsp        = itt_rsp_queued ? itt_rsp_queue_data : itt_rsp_rdata;

  isz_fifo_ram #(
      .T             (itt_t),
      .DEPTH         (4),
      .MACRO_MIN_BITS(1024)
  ) u_itt_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(itt_rsp_valid && !itt_rsp_direct),
      .s_ready(itt_rsp_ready),
      .s_data (itt_rsp_rdata),
      .m_valid(itt_rsp_queued),
      .m_ready(c_go && c_itt_need && itt_rsp_queued),
      .m_data (itt_rsp_queue_data),
      .level  (itt_rsp_level)
  );

  isz_fifo_ram #(
      .T             (ttt_t),
      .DEPTH         (4),
      .MACRO_MIN_BITS(1024)
  ) u_ttt_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ttt_rsp_valid),
      .s_ready(ttt_rsp_ready),
      .s_data (ttt_rsp_rdata),
      .m_valid(ttt_rsp_held),
      .m_ready(c_go && c_ttt_need),
      .m_data (ttt_rsp),
      .level  (ttt_rsp_level)
  );

  // Decide the event
  ctx_t c_ctx;
  rx_act_t recv_act;
  rx_act_t ack_act;
  rx_act_t c_act;
  logic    c_is_ack;

  assign c_ctx      = ctx_t'(c_view_word);
  assign c_itt_need = c_cls.itt_read && c_cls.itt_in_range;
  assign c_ttt_need = c_cls.ttt_read;
  assign c_is_ack   = c_evt.ptype == PT_BACK || c_evt.ptype == PT_EACK || c_evt.ptype == PT_NACK;

  assign recv_act = isz_rx_recv::decide(
      .evt            (c_evt),
      .cls            (c_cls),
      .ctx            (c_ctx),
      .now            (now),
      .params         (params),
      .map_idx        (c_map_idx),
      .ttt            (ttt_rsp),
      .itt            (itt_rsp),
      .ttt_alloc_valid(ttt_alloc_valid),
      .ttt_alloc_idx  (ttt_alloc_idx),
      .ttt_level      (ttt_level),
      .atag           (ttt_alloc_tag)
  );

  assign ack_act = isz_rx_ack::decide(
      .evt(c_evt),
      .cls(c_cls),
      .ctx(c_ctx),
      .now(now),
      .itt(itt_rsp)
  );

  // Take each field from the decision that can change it. The ACK decision leaves the data
  // fields at zero and the other decision leaves the peer, sender and rate fields as granted,
  // so only the fields both can change need a select.
  always_comb begin
    c_act              = recv_act;
    c_act.ctx.peer     = ack_act.ctx.peer;
    c_act.ctx.snd      = ack_act.ctx.snd;
    c_act.ctx.cc       = ack_act.ctx.cc;
    c_act.itt_link     = ack_act.itt_link;
    c_act.rue_valid    = ack_act.rue_valid;
    c_act.sample       = ack_act.sample;
    c_act.fu_note      = ack_act.fu_note;
    if (c_is_ack) begin
      c_act.ctx.txn      = ack_act.ctx.txn;
      c_act.mask         = ack_act.mask;
      c_act.itt_entry    = ack_act.itt_entry;
      c_act.fu_valid     = ack_act.fu_valid;
      c_act.wake_valid   = ack_act.wake_valid;
      c_act.wake_ack     = ack_act.wake_ack;
      c_act.arm_valid    = ack_act.arm_valid;
      c_act.arm_kind     = ack_act.arm_kind;
      c_act.arm_deadline = ack_act.arm_deadline;
      c_act.cnt          = ack_act.cnt;
    end
  end
  assign c_go  = c_valid && (!d_valid || d_done) && (!c_itt_need || itt_rsp_held) &&
      (!c_ttt_need || ttt_rsp_held);
  assign c_free = !c_valid || c_go;

  assign ttt_alloc_ready = c_go && c_act.ttt_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_first <= 1'b0;
    end else begin
      if (c_go) d_valid <= 1'b1;
      else if (d_done) d_valid <= 1'b0;
      d_first <= c_go;
    end
  end

  always_ff @(posedge clk) begin
    if (c_go) begin
      d_act  <= c_act;
      d_conn <= c_evt.conn;
      d_need <= c_evt.need;
    end
  end

  // Load the first-cycle fields on every clock, because stage D reads them only in the cycle
  // after C moves on
  always_ff @(posedge clk) d_first_act <= c_act;

  // Write the pools, post the results and release
  localparam int TTT_WRITES = TTT_LINKS + 1;
  localparam int ITT_WRITES = 2;

  ttt_write_t [TTT_WRITES-1:0] ttt_writes;
  itt_write_t [ITT_WRITES-1:0] itt_writes;
  logic       [TTT_WRITES-1:0] ttt_done;
  logic       [ITT_WRITES-1:0] itt_done;
  logic                        free_done;
  logic       [TTT_WRITES-1:0] ttt_pending;
  logic       [ITT_WRITES-1:0] itt_pending;
  // The valid bit of the picked write is not read again
  // verilator lint_off UNUSEDSIGNAL
  ttt_write_t                  ttt_next;
  itt_write_t                  itt_next;
  // verilator lint_on UNUSEDSIGNAL
  logic       [TTT_WRITES-1:0] ttt_next_onehot;
  logic       [ITT_WRITES-1:0] itt_next_onehot;
  logic                        ttt_write_go;
  logic                        itt_write_go;
  logic                        free_pending;

  // Expand each link write into an entry write. Every link field gets the value, and the mask
  // picks the one group.
  always_comb begin
    ttt_writes[0] = d_act.ttt_entry;
    for (int w = 1; w < TTT_WRITES; w++) begin
      ttt_writes[w]                = '0;
      ttt_writes[w].valid          = d_act.ttt_links[w-1].valid;
      ttt_writes[w].idx            = d_act.ttt_links[w-1].idx;
      ttt_writes[w].mask           = d_act.ttt_links[w-1].mask;
      ttt_writes[w].data.list_prev = d_act.ttt_links[w-1].link;
      ttt_writes[w].data.list_next = d_act.ttt_links[w-1].link;
      ttt_writes[w].data.work_next = d_act.ttt_links[w-1].link;
      ttt_writes[w].data.nack_prev = d_act.ttt_links[w-1].link;
      ttt_writes[w].data.nack_next = d_act.ttt_links[w-1].link;
    end
    itt_writes[0]               = d_act.itt_entry;
    itt_writes[1]               = '0;
    itt_writes[1].valid         = d_act.itt_link.valid;
    itt_writes[1].idx           = d_act.itt_link.idx;
    itt_writes[1].mask          = d_act.itt_link.mask;
    itt_writes[1].data.q_next   = d_act.itt_link.link;
    itt_writes[1].data.rsn_next = d_act.itt_link.link;
  end

  always_comb begin
    for (int w = 0; w < TTT_WRITES; w++) ttt_pending[w] = ttt_writes[w].valid && !ttt_done[w];
    for (int w = 0; w < ITT_WRITES; w++) itt_pending[w] = itt_writes[w].valid && !itt_done[w];
  end

  // Pick the lowest write not yet accepted
  assign ttt_next_onehot = ttt_pending & (~ttt_pending + 1'b1);
  assign itt_next_onehot = itt_pending & (~itt_pending + 1'b1);

  always_comb begin
    ttt_next = '0;
    itt_next = '0;
    for (int w = 0; w < TTT_WRITES; w++) if (ttt_next_onehot[w]) ttt_next = ttt_writes[w];
    for (int w = 0; w < ITT_WRITES; w++) if (itt_next_onehot[w]) itt_next = itt_writes[w];
  end

  assign d_ttt_busy = d_valid && ttt_pending != '0;
  assign d_itt_busy = d_valid && itt_pending != '0;
  assign free_pending = d_valid && d_act.ttt_free && !free_done;
  assign ttt_write_go = d_ttt_busy && ttt_req_ready;
  assign itt_write_go = d_itt_busy && itw_req_ready;

  assign d_done = d_valid && (!d_ttt_busy || (ttt_write_go && (ttt_pending == ttt_next_onehot))) &&
      (!d_itt_busy || (itt_write_go && (itt_pending == itt_next_onehot))) &&
      (!free_pending || ttt_free_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ttt_done  <= '0;
      itt_done  <= '0;
      free_done <= 1'b0;
    end else if (d_done || !d_valid) begin
      ttt_done  <= '0;
      itt_done  <= '0;
      free_done <= 1'b0;
    end else begin
      if (ttt_write_go) ttt_done <= ttt_done | ttt_next_onehot;
      if (itt_write_go) itt_done <= itt_done | itt_next_onehot;
      if (free_pending && ttt_free_ready) free_done <= 1'b1;
    end
  end

  // Give each pool port to the writes first, then to the reads
  assign ttt_req_valid = d_ttt_busy || b_ttt_issue;
  assign ttt_req_write = d_ttt_busy;
  assign ttt_req_idx = d_ttt_busy ? ttt_next.idx : b_map_current;
  assign ttt_req_mask = d_ttt_busy ? ttt_next.mask : '0;
  assign ttt_req_wdata = ttt_next.data;

  // Read the ITT on one port and write it on another, so pull data moves once per cycle
  assign itt_req_valid = a_itt_issue;
  assign itt_req_write = 1'b0;
  assign itt_req_idx   = pidx_t'(a_key.itt_idx);
  assign itt_req_mask  = '0;
  assign itt_req_wdata = '0;

  assign itw_req_valid = d_itt_busy;
  assign itw_req_write = 1'b1;
  assign itw_req_idx   = itt_next.idx;
  assign itw_req_mask  = itt_next.mask;
  assign itw_req_wdata = itt_next.data;

  assign ttt_free_valid = free_pending;
  assign ttt_free_idx = d_act.ttt_free_idx;

  // Advance the receive windows on release
  ctx_t release_ctx;
  logic receipt_skipped;
  psn_t rcv_base;
  psn_t ack_base;
  psn_t req_base;
  logic [DATA_WIN-1:0] rcv_bitmap;
  logic [DATA_WIN-1:0] ack_bitmap;
  logic [REQ_WIN-1:0] req_bitmap;

  isz_rx_advance #(
      .WIDTH(DATA_WIN)
  ) u_rcv_advance (
      .base      (d_act.ctx.rwin.rcv_base),
      .bitmap    (d_act.ctx.rwin.rcv_bitmap),
      .new_base  (rcv_base),
      .new_bitmap(rcv_bitmap)
  );

  isz_rx_advance #(
      .WIDTH(DATA_WIN)
  ) u_ack_advance (
      .base      (d_act.ctx.rwin.ack_base),
      .bitmap    (d_act.ctx.rwin.ack_bitmap),
      .new_base  (ack_base),
      .new_bitmap(ack_bitmap)
  );

  isz_rx_advance #(
      .WIDTH(REQ_WIN)
  ) u_req_advance (
      .base      (d_act.ctx.rwin.req_base),
      .bitmap    (d_act.ctx.rwin.req_bitmap),
      .new_base  (req_base),
      .new_bitmap(req_bitmap)
  );

  always_comb begin
    release_ctx                 = d_act.ctx;
    release_ctx.rwin.rcv_base   = rcv_base;
    release_ctx.rwin.rcv_bitmap = rcv_bitmap;
    release_ctx.rwin.ack_base   = ack_base;
    release_ctx.rwin.ack_bitmap = ack_bitmap;
    release_ctx.rwin.req_base   = req_base;
    release_ctx.rwin.req_bitmap = req_bitmap;
    release_ctx.snd.receipt_walks = d_act.ctx.snd.receipt_walks - 4'(receipt_skipped);
  end

  assign rel_valid = d_done;
  assign rel_conn  = d_conn;
  assign rel_mask  = d_act.mask;
  assign rel_ctx   = release_ctx;

  // Outputs on the first cycle of stage D
  logic d_out;

  assign d_out = d_valid && d_first;

  always_comb begin
    rxd         = '0;
    rxd.conn    = d_first_act.dlv.conn;
    rxd.op      = d_first_act.dlv.op;
    rxd.rsn     = d_first_act.dlv.rsn;
    rxd.psn     = d_first_act.dlv.psn;
    rxd.length  = d_first_act.dlv.length;
    rxd.handle  = d_first_act.dlv.handle;
    rxd.ttt_idx = d_first_act.dlv.ttt_idx;
    rxd.atag    = d_first_act.dlv.atag;
    rxd.retry   = d_first_act.dlv.retry;
    rxc         = '0;
    rxc.conn    = d_first_act.cpl.conn;
    rxc.op      = d_first_act.cpl.op;
    rxc.tag     = d_first_act.cpl.tag;
    rxc.rsn     = d_first_act.cpl.rsn;
    rxc.status  = d_first_act.cpl.status;
    rxc.code    = d_first_act.cpl.code;
    rxc.length  = d_first_act.cpl.length;
  end

  assign rxd_valid  = d_out && d_first_act.dlv_valid;
  assign rxc_valid  = d_out && d_first_act.cpl_valid;
  assign errq_valid = d_out && d_first_act.errq_valid;
  assign errq       = d_first_act.errq;

  // Count a format drop at the intake and a connection drop at the decision in one cycle
  // over two cycles. The carry is bounded by the packets between the two stages.
  localparam int DROP_CARRY_W = 5;

  cnt_evt_t                decision_cnt;
  logic [DROP_CARRY_W-1:0] bad_conn_carry;
  logic [DROP_CARRY_W-1:0] bad_conn_sum;

  assign decision_cnt = d_out ? d_first_act.cnt : '0;
  assign bad_conn_sum = bad_conn_carry + DROP_CARRY_W'(intake_cnt[CNT_RX_DROP_BAD_CONN]) +
      DROP_CARRY_W'(decision_cnt[CNT_RX_DROP_BAD_CONN]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bad_conn_carry <= '0;
    else bad_conn_carry <= bad_conn_sum - DROP_CARRY_W'(bad_conn_sum != '0);
  end

  always_comb begin
    cnt                       = intake_cnt | decision_cnt;
    cnt[CNT_RX_DROP_BAD_CONN] = bad_conn_sum != '0;
  end

  // Output FIFOs
  fu_evt_t                                 fu_in;
  isz_rue_pkg::rue_evt_t                   rue_in;
  wake_t                                   wake_in;
  arm_t                                    arm_in;
  arm_t                                    reclaim_in;
  arm_t                                    ack_arm;
  arm_t                                    reclaim_arm;
  logic                                    ack_arm_valid;
  logic                                    reclaim_arm_valid;
  logic                                    pick_reclaim;
  logic                                    reclaim_stalled;
  fu_evt_t                                 fu_out;
  logic                                    held_push_ready;
  logic                                    fu_push_ready;
  logic                                    rue_push_ready;
  logic                                    wake_push_ready;
  logic                                    arm_push_ready;
  logic                                    reclaim_push_ready;
  logic                  [OUT_LEVEL_W-1:0] held_level;
  logic                  [OUT_LEVEL_W-1:0] fu_level;
  logic                                    fu_merge;
  logic                                    fu_push;
  logic                                    fu_skip;
  logic                  [OUT_RAM_LEVEL_W-1:0] rue_level;
  logic                  [OUT_LEVEL_W-1:0] wake_level;
  logic                  [OUT_RAM_LEVEL_W-1:0] arm_level;
  logic                  [OUT_RAM_LEVEL_W-1:0] reclaim_level;

  always_comb begin
    fu_in.conn       = d_conn;
    fu_in.note       = d_first_act.fu_note;

    rue_in           = '0;
    rue_in.conn      = d_conn;
    rue_in.gen       = d_act.ctx.ctl.gen;
    rue_in.kind      = d_first_act.sample.kind;
    rue_in.state     = d_act.ctx.cc.state;
    rue_in.acked     = d_first_act.sample.acked;
    rue_in.t1        = d_first_act.sample.t1;
    rue_in.rx_time   = d_first_act.sample.rx_time;
    rue_in.residence = d_first_act.sample.residence;

    wake_in.conn     = d_conn;
    wake_in.ack      = d_first_act.wake_ack;

    arm_in.order     = order;
    arm_in.id        = {d_conn, fu_skip ? TK_RETX : d_first_act.arm_kind};
    arm_in.cancel    = 1'b0;
    arm_in.deadline  = fu_skip ? now : d_first_act.arm_deadline;

    reclaim_in.order    = order;
    reclaim_in.id       = {d_conn, TK_RECLAIM};
    reclaim_in.cancel   = 1'b0;
    reclaim_in.deadline = d_first_act.reclaim_deadline;
  end

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(OUT_DEPTH)
  ) u_held_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d_out && d_first_act.held_valid),
      .s_ready(held_push_ready),
      .s_data (d_conn),
      .m_valid(held_valid),
      .m_ready(held_ready),
      .m_data (held_conn),
      .level  (held_level)
  );

  // Merge follow-ups of one connection, because one walk serves all the ACKs before it. An ACK's
  // follow-up the queue cannot take is skipped, so a slow walk never holds up the stream, and the
  // ACK arms the retransmit timer for now instead. Its fire runs the same walk, while the timer
  // may otherwise be far off or cancelled. A NACK that arms its own timer skips without it. Pull
  // data, resyncs, order-wait NACKs, ending NACKs and the receipts of retried copies reserve
  // their place, because a completion or a note may have no other walk to carry it. The RNR
  // NACK of a first copy can skip, and its receipt then leaves the count of receipt walks alone.
  isz_rx_fu_queue #(
      .DEPTH(OUT_DEPTH)
  ) u_fu_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fu_push),
      .s_ready(fu_push_ready),
      .s_data (fu_in),
      .s_merge(fu_merge),
      .m_valid(fu_valid),
      .m_ready(fu_ready),
      .m_data (fu_out),
      .level  (fu_level)
  );

  assign fu_conn = fu_out.conn;
  assign fu_note = fu_out.note;

  isz_fifo_ram #(
      .T             (isz_rue_pkg::rue_evt_t),
      .DEPTH         (OUT_RAM_DEPTH),
      .MACRO_MIN_BITS(1024)
  ) u_rue_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d_out && d_first_act.rue_valid),
      .s_ready(rue_push_ready),
      .s_data (rue_in),
      .m_valid(rue_valid),
      .m_ready(rue_ready),
      .m_data (rue_evt),
      .level  (rue_level)
  );

  isz_fifo #(
      .T    (wake_t),
      .DEPTH(OUT_DEPTH)
  ) u_wake_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d_out && d_first_act.wake_valid),
      .s_ready(wake_push_ready),
      .s_data (wake_in),
      .m_valid(wake_valid),
      .m_ready(wake_ready),
      .m_data (wake),
      .level  (wake_level)
  );

  isz_fifo_ram #(
      .T             (arm_t),
      .DEPTH         (OUT_RAM_DEPTH),
      .MACRO_MIN_BITS(512)
  ) u_arm_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d_out && (d_first_act.arm_valid || fu_skip)),
      .s_ready(arm_push_ready),
      .s_data (arm_in),
      .m_valid(ack_arm_valid),
      .m_ready(arm_ready && !pick_reclaim),
      .m_data (ack_arm),
      .level  (arm_level)
  );

  // Reclaim timers have their own queue, because one packet can arm both timers
  isz_fifo_ram #(
      .T             (arm_t),
      .DEPTH         (OUT_RAM_DEPTH),
      .MACRO_MIN_BITS(512)
  ) u_reclaim_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d_out && d_first_act.reclaim_arm),
      .s_ready(reclaim_push_ready),
      .s_data (reclaim_in),
      .m_valid(reclaim_arm_valid),
      .m_ready(arm_ready && pick_reclaim),
      .m_data (reclaim_arm),
      .level  (reclaim_level)
  );

  // Offer the older head, and keep a stalled reclaim arm on the port until it is taken
  order_t reclaim_gap;

  assign reclaim_gap  = reclaim_arm.order - ack_arm.order;
  assign pick_reclaim = reclaim_arm_valid &&
      (!ack_arm_valid || reclaim_stalled || reclaim_gap[ORDER_W-1]);
  assign arm_valid    = ack_arm_valid || reclaim_arm_valid;
  assign arm          = pick_reclaim ? reclaim_arm : ack_arm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reclaim_stalled <= 1'b0;
    else reclaim_stalled <= pick_reclaim && !arm_ready;
  end

  // Reserve output slots from intake until release
  reserve_t reserved_dlv;
  reserve_t reserved_cpl;
  reserve_t reserved_held;
  reserve_t reserved_fu;
  reserve_t reserved_rue;
  reserve_t reserved_wake;
  reserve_t reserved_arm;
  reserve_t reserved_reclaim;
  reserve_t dlv_credits;
  reserve_t cpl_credits;
  rx_need_t take;
  rx_need_t give;

  // Return the reservations in the cycle the outputs are pushed. Returning them
  // at the release would count a pushed entry twice while pool writes hold
  // stage D, and the intake would withdraw an acquire or drop a header.
  assign take = reserve_valid ? reserve : '0;
  assign give = d_out ? d_need : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_dlv  <= '0;
      reserved_cpl  <= '0;
      reserved_held <= '0;
      reserved_fu   <= '0;
      reserved_rue  <= '0;
      reserved_wake <= '0;
      reserved_arm  <= '0;
      reserved_reclaim <= '0;
      dlv_credits   <= reserve_t'(CREDITS);
      cpl_credits   <= reserve_t'(CREDITS);
    end else begin
      reserved_dlv  <= reserved_dlv + reserve_t'(take.dlv) - reserve_t'(give.dlv);
      reserved_cpl  <= reserved_cpl + reserve_t'(take.cpl) - reserve_t'(give.cpl);
      reserved_held <= reserved_held + reserve_t'(take.held) - reserve_t'(give.held);
      reserved_fu   <= reserved_fu + reserve_t'(take.fu) - reserve_t'(give.fu);
      reserved_rue  <= reserved_rue + reserve_t'(take.rue) - reserve_t'(give.rue);
      reserved_wake <= reserved_wake + reserve_t'(take.wake) - reserve_t'(give.wake);
      reserved_arm  <= reserved_arm + reserve_t'(take.arm) - reserve_t'(give.arm);
      reserved_reclaim <= reserved_reclaim + reserve_t'(take.reclaim) - reserve_t'(give.reclaim);
      dlv_credits   <= dlv_credits + reserve_t'(rxd_credit) - reserve_t'(rxd_valid);
      cpl_credits   <= cpl_credits + reserve_t'(rxc_credit) - reserve_t'(rxc_valid);
    end
  end

  always_comb begin
    room.dlv  = dlv_credits > reserved_dlv;
    room.cpl  = cpl_credits > reserved_cpl;
    room.held = reserve_t'(held_level) + reserved_held < reserve_t'(OUT_DEPTH);
    room.fu   = reserve_t'(fu_level) + reserved_fu < reserve_t'(OUT_DEPTH);
    room.rue  = reserve_t'(rue_level) + reserved_rue < reserve_t'(OUT_DEPTH);
    room.wake = reserve_t'(wake_level) + reserved_wake < reserve_t'(OUT_DEPTH);
    room.arm  = reserve_t'(arm_level) + reserved_arm < reserve_t'(OUT_DEPTH);
    room.reclaim = reserve_t'(reclaim_level) + reserved_reclaim < reserve_t'(OUT_DEPTH);
  end

  // Leave the reserved places, and one more, to the follow-ups that cannot skip. The spare place
  // keeps the room of a waiting intake head from falling.
  assign fu_push = d_out && d_first_act.fu_valid &&
      (d_need.fu || fu_merge || reserve_t'(fu_level) + reserved_fu + 1'b1 < reserve_t'(OUT_DEPTH));
  assign fu_skip = d_out && d_first_act.fu_valid && !fu_push && !d_first_act.arm_valid;

  // Take a skipped receipt back off the count at release. Hold the flag, because pool writes
  // can keep the release past the first cycle of stage D.
  logic receipt_skipped_now;
  logic receipt_skipped_held;

  assign receipt_skipped_now = d_out && d_first_act.fu_note.receipt.valid && !fu_push;

  always_ff @(posedge clk) begin
    if (d_out) receipt_skipped_held <= receipt_skipped_now;
  end

  assign receipt_skipped = d_first ? receipt_skipped_now : receipt_skipped_held;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_acquire_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(acq_conn));

  a_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> !slot_full[grant_ptr]);

  // Record the connection of each grant
  conn_t slot_conn[SLOTS];

  always_ff @(posedge clk) if (gnt_valid) slot_conn[grant_ptr] <= gnt_conn;

  a_grant_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      a_valid |-> slot_conn[a_slot] == a_key.conn);

  a_view_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      c_valid |-> slot_conn[c_slot] == c_evt.conn);

  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slots_busy <= (SLOT_W + 1)'(SLOTS));

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_out |-> (!d_first_act.held_valid || held_push_ready) &&
                (!(d_first_act.fu_valid && d_need.fu) || fu_push_ready) &&
                (!d_first_act.rue_valid || rue_push_ready) &&
                (!d_first_act.wake_valid || wake_push_ready) &&
                (!(d_first_act.arm_valid || fu_skip) || arm_push_ready) &&
                (!d_first_act.reclaim_arm || reclaim_push_ready));

  a_delivery_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_out |-> (!d_first_act.dlv_valid || d_need.dlv) &&
                (!d_first_act.cpl_valid || d_need.cpl) &&
                (!d_first_act.held_valid || d_need.held) &&
                (!d_first_act.rue_valid || d_need.rue) &&
                (!d_first_act.wake_valid || d_need.wake) &&
                (!(d_first_act.arm_valid || fu_skip) || d_need.arm) &&
                (!d_first_act.reclaim_arm || d_need.reclaim));

  c_follow_up_skipped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fu_skip);

  c_receipt_skipped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) receipt_skipped_now);

  c_follow_up_merged :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fu_push && fu_merge);

  // A connection's receipts wait in the ten follow-up places or among the four walks of loss
  // recovery, so the count never wraps
  a_receipt_walks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      c_go && c_act.fu_note.receipt.valid |-> c_ctx.snd.receipt_walks != '1);

  // A receipt with a reserved place always gets its walk, which counts it off
  a_receipt_walked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_out && d_first_act.fu_note.receipt.valid && d_need.fu |-> fu_push);

  // The resend hold never outlives the count, because an ending NACK reserves its place
  a_hold_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid && rel_mask[SEG_SND] && rel_ctx.snd.ended_hold |-> rel_ctx.snd.receipt_walks != '0);

  a_skip_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid && receipt_skipped |-> d_act.ctx.snd.receipt_walks != '0);

  a_credits_positive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!rxd_valid || dlv_credits != '0) && (!rxc_valid || cpl_credits != '0));

  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!itt_rsp_valid || itt_rsp_ready) && (!ttt_rsp_valid || ttt_rsp_ready));

  a_decision_merged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      c_valid |-> c_act == (c_is_ack ? ack_act : recv_act));

  a_ram_queues_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(rue_level) <= OUT_DEPTH && 32'(arm_level) <= OUT_DEPTH &&
      32'(reclaim_level) <= OUT_DEPTH);

  a_responses_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itt_rsp_level <= 3'd3 && ttt_rsp_level <= 3'd2);

  a_spare_blocks_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) b_spare_valid |-> !a_go);

  a_drop_carry_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bad_conn_carry != '1);

  a_take_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ttt_alloc_ready |-> ttt_alloc_valid);

  a_write_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid |-> !free_pending || ttt_free_ready);
`endif

endmodule
