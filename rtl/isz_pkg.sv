// Isonzo-RDMA shared definitions

package isz_pkg;

  // Configuration
  typedef struct packed {
    int unsigned conns;
    int unsigned data_window;
    int unsigned req_window;
    int unsigned pool_per_conn;
    int unsigned timers_per_conn;
    int unsigned ctx_slices;
    int unsigned cache_lines;
    int unsigned ctx_banks;
    int unsigned cal_slots;
    int unsigned cal_slot_ns;
    int unsigned wheel_l0_slots;
    int unsigned wheel_l1_slots;
    int unsigned wheel_slot_ns;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
    conns: 2048,
    data_window: 128,
    req_window: 32,
    pool_per_conn: 4,
    timers_per_conn: 4,
    ctx_slices: 2,
    cache_lines: 16,
    ctx_banks: 4,
    cal_slots: 1024,
    cal_slot_ns: 32,
    wheel_l0_slots: 512,
    wheel_l1_slots: 256,
    wheel_slot_ns: 32
  };

  // The layout configuration differs from the default only in its connection count.
  localparam cfg_t CFG_C256 = '{
    conns: 256,
    data_window: 128,
    req_window: 32,
    pool_per_conn: 4,
    timers_per_conn: 4,
    ctx_slices: 2,
    cache_lines: 16,
    ctx_banks: 4,
    cal_slots: 1024,
    cal_slot_ns: 32,
    wheel_l0_slots: 512,
    wheel_l1_slots: 256,
    wheel_slot_ns: 32
  };

  // Derived sizes
  function automatic int unsigned pool_entries(cfg_t cfg);
    return cfg.conns * cfg.pool_per_conn;
  endfunction

  function automatic int unsigned timer_count(cfg_t cfg);
    return cfg.conns * cfg.timers_per_conn;
  endfunction

  // Widths at the largest supported size. Smaller configurations leave the
  // upper bits zero, and synthesis removes them.
  localparam int CONN_W = 11;
  localparam int WIRE_CONN_W = 16;
  localparam int POOL_W = 13;
  localparam int WIRE_IDX_W = 16;
  localparam int PSN_W = 24;
  localparam int RSN_W = 24;
  localparam int T1_W = 32;
  localparam int TIME_W = 64;
  localparam int HANDLE_W = 48;
  localparam int LEN_W = 13;
  localparam int WIRE_LEN_W = 16;
  localparam int TAG_W = 16;
  localparam int ATAG_W = 8;
  localparam int CODE_W = 8;
  localparam int DELAY_W = 16;
  localparam int ATTEMPT_W = 3;
  // RNR retries of one push, kept below the attempt space so an attempt number never wraps
  localparam int RNR_RETRY_LIMIT = 7;
  localparam int GEN_W = 8;
  localparam int RETX_W = 4;
  localparam int TKIND_W = 2;
  localparam int TIMER_ID_W = CONN_W + TKIND_W;
  localparam int DATA_WIN = 128;
  localparam int REQ_WIN = 32;
  localparam int DWIN_W = 8;
  localparam int RWIN_W = 6;
  localparam int CWND_W = 24;
  localparam int PACE_W = 24;
  localparam int BEAT_W = 256;
  localparam int MAX_LEN = 4096;

  typedef logic [CONN_W-1:0] conn_t;
  typedef logic [POOL_W-1:0] pidx_t;
  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [RSN_W-1:0] rsn_t;
  typedef logic [T1_W-1:0] t1_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [ATAG_W-1:0] atag_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [ATTEMPT_W-1:0] attempt_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [TIMER_ID_W-1:0] timer_id_t;
  typedef logic [CWND_W-1:0] cwnd_t;
  typedef logic [PACE_W-1:0] pace_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Serial-number comparison of sequence numbers
  function automatic logic psn_lt(psn_t a, psn_t b);
    psn_t diff;
    diff = a - b;
    return diff[PSN_W-1];
  endfunction

  function automatic logic t1_before_eq(t1_t a, t1_t b);
    t1_t diff;
    diff = b - a;
    return !diff[T1_W-1];
  endfunction

  // Enumerations
  typedef enum logic [1:0] {
    CONN_IDLE = 2'd0,
    CONN_ACTIVE = 2'd1,
    CONN_RECLAIMING = 2'd2,
    CONN_ERROR = 2'd3
  } conn_state_e;

  typedef enum logic {
    OP_PUSH = 1'b0,
    OP_PULL = 1'b1
  } op_e;

  typedef enum logic [2:0] {
    ST_SUCCESS = 3'd0,
    ST_CIE = 3'd1,
    ST_RETRY_EXHAUSTED = 3'd2,
    ST_RECLAIMED = 3'd3,
    ST_TORN_DOWN = 3'd4,
    ST_NOT_ACTIVE = 3'd5
  } status_e;

  typedef enum logic [1:0] {
    RSP_SUCCESS = 2'd0,
    RSP_RNR = 2'd1,
    RSP_CIE = 2'd2
  } rsp_kind_e;

  typedef enum logic [3:0] {
    PT_NONE = 4'd0,
    PT_PUSH = 4'd1,
    PT_PULL_REQ = 4'd2,
    PT_PULL_DATA = 4'd3,
    PT_RESYNC = 4'd4,
    PT_NACK = 4'd5,
    PT_NACK_QUERY = 4'd6,
    PT_BACK = 4'd7,
    PT_EACK = 4'd8
  } pkt_type_e;

  typedef enum logic [2:0] {
    NK_OUT_OF_WINDOW = 3'd0,
    NK_RNR = 3'd1,
    NK_CIE = 3'd2,
    NK_ORDER_WAIT = 3'd3,
    NK_NONE_PENDING = 3'd4
  } nack_kind_e;

  typedef enum logic [1:0] {
    TK_RETX = 2'd0,
    TK_RNR = 2'd1,
    TK_ACK = 2'd2,
    TK_RECLAIM = 2'd3
  } timer_kind_e;

  typedef enum logic [2:0] {
    PORT_RX = 3'd0,
    PORT_TX = 3'd1,
    PORT_TIMER = 3'd2,
    PORT_RATE = 3'd3,
    PORT_ULP = 3'd4,
    PORT_CFG = 3'd5
  } ctx_port_e;
  localparam int NUM_CTX_PORTS = 6;

  // ULP streams (defaults of the top's type parameters)
  typedef struct packed {
    conn_t   conn;
    op_e     op;
    len_t    length;
    handle_t handle;
    tag_t    tag;
  } ulp_req_t;

  typedef struct packed {
    pidx_t     ttt_idx;
    atag_t     atag;
    rsp_kind_e kind;
    delay_t    rnr_delay;
    code_t     code;
    handle_t   handle;
    len_t      length;
  } ulp_rsp_t;

  typedef struct packed {
    conn_t   conn;
    op_e     op;
    rsn_t    rsn;
    psn_t    psn;
    len_t    length;
    handle_t handle;
    pidx_t   ttt_idx;
    atag_t   atag;
    logic    retry;
  } ulp_dlv_t;

  typedef struct packed {
    conn_t   conn;
    op_e     op;
    tag_t    tag;
    rsn_t    rsn;
    status_e status;
    code_t   code;
    len_t    length;
  } ulp_cpl_t;

  // Ending NACK taken by the receive intake and not yet decided, which the scheduler's build
  // stage compares with each push copy
  localparam int NACK_ENDS = 4;

  typedef struct packed {
    logic  valid;
    conn_t conn;
    pidx_t itt_idx;
    rsn_t  rsn;
  } nack_end_t;

  // Wire header, one 256-bit beat. Every packet type uses this layout and
  // leaves the fields it does not carry at zero.
  typedef struct packed {
    pkt_type_e               ptype;
    logic                    retry;
    attempt_t                attempt;
    logic [WIRE_CONN_W-1:0]  dst_conn;
    logic [WIRE_CONN_W-1:0]  src_conn;
    psn_t                    psn;
    rsn_t                    rsn;
    logic [WIRE_IDX_W-1:0]   itt_idx;
    t1_t                     t1;
    logic [WIRE_LEN_W-1:0]   length;
    handle_t                 handle;
    logic                    req_window;
    nack_kind_e              nack_kind;
    code_t                   code;
    delay_t                  delay;
    logic [27:0]             reserved;
  } hdr_data_t;

  typedef struct packed {
    pkt_type_e               ptype;
    logic                    retry_valid;
    attempt_t                retry_attempt;
    logic [WIRE_CONN_W-1:0]  dst_conn;
    logic [WIRE_CONN_W-1:0]  src_conn;
    psn_t                    rcv_base;
    psn_t                    ack_base;
    psn_t                    req_base;
    t1_t                     echo_t1;
    logic [31:0]             residence;
    psn_t                    retry_psn;
    logic [REQ_WIN-1:0]      req_bitmap;
    logic [23:0]             reserved;
  } hdr_ack_t;

  typedef struct packed {
    logic [DATA_WIN-1:0] rcv_bitmap;
    logic [DATA_WIN-1:0] ack_bitmap;
  } hdr_eack_ext_t;

  // Context segments
  typedef enum logic [2:0] {
    SEG_CTL = 3'd0,
    SEG_SND = 3'd1,
    SEG_PEER = 3'd2,
    SEG_RWIN = 3'd3,
    SEG_RCV = 3'd4,
    SEG_TXN = 3'd5,
    SEG_CC = 3'd6
  } seg_e;
  localparam int NUM_SEGS = 7;
  typedef logic [NUM_SEGS-1:0] seg_mask_t;

  // Receive port view
  localparam seg_mask_t VIEW_RX = seg_mask_t'(1 << SEG_CTL | 1 << SEG_SND | 1 << SEG_PEER | 1 << SEG_RWIN | 1 << SEG_RCV | 1 << SEG_TXN | 1 << SEG_CC);

  // Transmit port view
  localparam seg_mask_t VIEW_TX = '1;

  // Timer port view
  localparam seg_mask_t VIEW_TIMER = seg_mask_t'((1 << SEG_CTL) | (1 << SEG_SND) | (1 << SEG_PEER) | (1 << SEG_TXN));

  // Rate port view
  localparam seg_mask_t VIEW_RATE = seg_mask_t'((1 << SEG_CTL) | (1 << SEG_CC));

  // ULP port view
  localparam seg_mask_t VIEW_ULP = seg_mask_t'((1 << SEG_CTL) | (1 << SEG_SND) | (1 << SEG_RWIN) | (1 << SEG_RCV) | (1 << SEG_TXN));

  // Configuration port view
  localparam seg_mask_t VIEW_CFG = '1;

  // Views in port order
  localparam seg_mask_t [NUM_CTX_PORTS-1:0] CTX_VIEWS = {VIEW_CFG, VIEW_ULP, VIEW_RATE, VIEW_TIMER, VIEW_TX, VIEW_RX};

  // Ports whose grants may pass their older acquires of other connections
  localparam logic [NUM_CTX_PORTS-1:0] CTX_PASS = NUM_CTX_PORTS'(1) << PORT_TX;

  // Locks a context-store client may hold
  localparam int CTX_HELD = 4;
  localparam int CTX_SLOT_W = 2;

  typedef struct packed {
    pidx_t head;
    pidx_t tail;
    logic  valid;
  } list_t;

  typedef struct packed {
    conn_state_e             state;
    logic                    ordered;
    logic [WIRE_CONN_W-1:0]  peer_conn;
    gen_t                    gen;
    logic [3:0]              reserved;
  } ctx_ctl_t;

  typedef struct packed {
    psn_t        next_psn;
    psn_t        next_req_psn;
    list_t       send_order;
    list_t       retx;
    logic        tx_blocked;
    logic        retx_timer_armed;
    t1_t         rack_t1;
    logic [23:0] rack_rtt;
    logic [23:0] srtt;
    logic [3:0]  rto_backoff;
    t1_t         last_ack_time;
    logic        query_pending;
    logic        probe_pending;
    logic        scan_valid;
    pidx_t       scan_from;
    logic [3:0]  receipt_walks;
    logic        ended_hold;
  } ctx_snd_t;

  typedef struct packed {
    psn_t                rcv_base;
    psn_t                ack_base;
    logic [DATA_WIN-1:0] rcv_bitmap;
    logic [DATA_WIN-1:0] ack_bitmap;
    psn_t                req_base;
    logic [REQ_WIN-1:0]  req_bitmap;
    logic                retry_valid;
    psn_t                retry_psn;
    attempt_t            retry_attempt;
  } ctx_peer_t;

  // Retry receipt that a follow-up carries to loss recovery
  typedef struct packed {
    logic     valid;
    psn_t     psn;
    attempt_t attempt;
  } receipt_t;

  typedef struct packed {
    psn_t                rcv_base;
    psn_t                ack_base;
    logic [DATA_WIN-1:0] rcv_bitmap;
    logic [DATA_WIN-1:0] ack_bitmap;
    psn_t                req_base;
    logic [REQ_WIN-1:0]  req_bitmap;
  } ctx_rwin_t;

  typedef struct packed {
    logic [7:0] unacked;
    logic       ack_owed;
    logic       ack_timer_armed;
    t1_t        echo_t1;
    t1_t        echo_rx_time;
    rsn_t       next_dlv_rsn;
    list_t      held;
    rsn_t       held_tail_rsn;
    list_t      nack;
    pidx_t      nack_cursor;
    logic       nack_cursor_valid;
    logic       none_pending_owed;
    logic       oow_owed;
    psn_t       oow_psn;
    logic       oow_req;
    logic       order_wait_owed;
    psn_t       order_wait_psn;
    logic       order_wait_req;
    rsn_t       order_wait_rsn;
    pidx_t      order_wait_itt;
    attempt_t   order_wait_attempt;
    code_t      order_wait_code;
    logic       rnr_blocked;
    rsn_t       rnr_blocked_rsn;
    logic       retry_valid;
    psn_t       retry_psn;
    attempt_t   retry_attempt;
    logic       head_nack_owed;
    logic [2:0] reserved;
  } ctx_rcv_t;

  typedef struct packed {
    rsn_t       next_rsn;
    list_t      itt_list;
    list_t      push_q;
    list_t      pull_q;
    list_t      rnr_q;
    list_t      ttt_list;
    list_t      pull_data_q;
    list_t      target_rnr_q;
    logic [POOL_W:0] itt_count;
    logic [POOL_W:0] ttt_count;
    logic       rnr_tail_resync;
    logic [2:0] reserved;
  } ctx_txn_t;

  // Rate-update engine state is opaque here; isz_rue_pkg::cc_state_t gives its fields.
  localparam int CC_STATE_W = 128;

  typedef enum logic [1:0] {
    RUE_ACK = 2'd0,
    RUE_NACK = 2'd1,
    RUE_RETRANSMIT = 2'd2
  } rue_kind_e;

  typedef struct packed {
    logic [CC_STATE_W-1:0] state;
    logic                  pending;
    logic                  retrigger;
    logic                  has_sample;
    rue_kind_e             sample_kind;
    logic [15:0]           sample_acked;
    t1_t                   sample_t1;
    t1_t                   sample_rx_time;
    logic [31:0]           sample_residence;
  } ctx_cc_t;

  typedef struct packed {
    ctx_cc_t   cc;
    ctx_txn_t  txn;
    ctx_rcv_t  rcv;
    ctx_rwin_t rwin;
    ctx_peer_t peer;
    ctx_snd_t  snd;
    ctx_ctl_t  ctl;
  } ctx_t;

  localparam int CTX_W = $bits(ctx_t);

  // Segment boundaries within ctx_t, lowest segment first
  localparam int SEG_W_CTL = $bits(ctx_ctl_t);
  localparam int SEG_W_SND = $bits(ctx_snd_t);
  localparam int SEG_W_PEER = $bits(ctx_peer_t);
  localparam int SEG_W_RWIN = $bits(ctx_rwin_t);
  localparam int SEG_W_RCV = $bits(ctx_rcv_t);
  localparam int SEG_W_TXN = $bits(ctx_txn_t);
  localparam int SEG_W_CC = $bits(ctx_cc_t);

  function automatic int seg_width(int seg);
    case (seg)
      0: return SEG_W_CTL;
      1: return SEG_W_SND;
      2: return SEG_W_PEER;
      3: return SEG_W_RWIN;
      4: return SEG_W_RCV;
      5: return SEG_W_TXN;
      default: return SEG_W_CC;
    endcase
  endfunction

  function automatic int seg_lsb(int seg);
    int lsb;
    lsb = 0;
    for (int s = 0; s < seg; s++) lsb += seg_width(s);
    return lsb;
  endfunction

  localparam int SEG_W_MAX = SEG_W_PEER;

  // Pool entries. Each pool keeps its entry in field groups, one RAM per
  // group, so one group can be written without a read-modify-write.
  localparam int POOL_GROUPS_MAX = 8;

  // Packet descriptor
  typedef struct packed {
    conn_t     conn;
    pkt_type_e ptype;
    psn_t      psn;
    rsn_t      rsn;
    logic      req_window;
    handle_t   handle;
    len_t      length;
    pidx_t     itt_idx;
    pidx_t     ttt_idx;
    code_t     code;
  } desc_static_t;

  typedef struct packed {
    t1_t                 send_t1;
    logic [RETX_W-1:0]   retx_count;
    attempt_t            attempt;
    logic                retry;
    logic                resync;
    logic                resync_sent;
    logic                on_retx;
    logic                order_hold;
  } desc_dyn_t;

  typedef struct packed {
    desc_static_t st;
    desc_dyn_t    dyn;
    pidx_t        next;
  } desc_t;

  localparam int DESC_GROUPS = 3;
  localparam int DESC_GW[POOL_GROUPS_MAX] = '{
    POOL_W, $bits(desc_dyn_t), $bits(desc_static_t), 0, 0, 0, 0, 0
  };
  localparam int DESC_G_NEXT = 0;
  localparam int DESC_G_DYN = 1;
  localparam int DESC_G_STATIC = 2;

  // Initiator transaction
  typedef enum logic [2:0] {
    ITT_QUEUED = 3'd0,
    ITT_SENT = 3'd1,
    ITT_RNR_WAIT = 3'd2,
    ITT_RESYNC_WAIT = 3'd3,
    ITT_COMPLETE = 3'd4,
    ITT_REPORTED = 3'd5,
    ITT_RESYNC_REPORTED = 3'd6
  } itt_state_e;

  typedef struct packed {
    conn_t   conn;
    rsn_t    rsn;
    tag_t    tag;
    op_e     op;
    len_t    length;
    handle_t handle;
    t1_t     start_time;
  } itt_static_t;

  typedef struct packed {
    itt_state_e state;
    status_e    status;
    code_t      code;
    psn_t       psn;
    attempt_t   attempt;
    pidx_t      desc_idx;
    logic       data_received;
    len_t       received_length;
    t1_t        due;
  } itt_dyn_t;

  typedef struct packed {
    itt_static_t st;
    itt_dyn_t    dyn;
    pidx_t       q_next;
    pidx_t       rsn_next;
  } itt_t;

  localparam int ITT_GROUPS = 4;
  localparam int ITT_GW[POOL_GROUPS_MAX] = '{
    POOL_W, POOL_W, $bits(itt_dyn_t), $bits(itt_static_t), 0, 0, 0, 0
  };
  localparam int ITT_G_RSN_NEXT = 0;
  localparam int ITT_G_Q_NEXT = 1;
  localparam int ITT_G_DYN = 2;
  localparam int ITT_G_STATIC = 3;

  // Target transaction
  typedef enum logic [2:0] {
    TTT_FREE = 3'd0,
    TTT_HELD = 3'd1,
    TTT_WITH_ULP = 3'd2,
    TTT_NACKED = 3'd3,
    TTT_CLOSED = 3'd4,
    TTT_PULL_QUEUED = 3'd5,
    TTT_PULL_SENT = 3'd6,
    TTT_RNR_WAIT = 3'd7
  } ttt_state_e;

  typedef struct packed {
    conn_t   conn;
    op_e     op;
    rsn_t    rsn;
    psn_t    psn;
    pidx_t   itt_idx;
    len_t    length;
    handle_t handle;
    attempt_t attempt;
    t1_t     start_time;
    atag_t   atag;
  } ttt_static_t;

  typedef struct packed {
    ttt_state_e state;
    nack_kind_e nack_kind;
    code_t      code;
    delay_t     delay;
    handle_t    reply_handle;
    len_t       reply_length;
    pidx_t      desc_idx;
    t1_t        due;
    logic       nack_sent;
  } ttt_dyn_t;

  typedef struct packed {
    ttt_static_t st;
    ttt_dyn_t    dyn;
    pidx_t       nack_next;
    pidx_t       nack_prev;
    pidx_t       work_next;
    pidx_t       list_next;
    pidx_t       list_prev;
  } ttt_t;

  localparam int TTT_GROUPS = 7;
  localparam int TTT_GW[POOL_GROUPS_MAX] = '{
    POOL_W, POOL_W, POOL_W, POOL_W, POOL_W, $bits(ttt_dyn_t), $bits(ttt_static_t), 0
  };
  localparam int TTT_G_LIST_PREV = 0;
  localparam int TTT_G_LIST_NEXT = 1;
  localparam int TTT_G_WORK_NEXT = 2;
  localparam int TTT_G_NACK_PREV = 3;
  localparam int TTT_G_NACK_NEXT = 4;
  localparam int TTT_G_DYN = 5;
  localparam int TTT_G_STATIC = 6;

  // Global parameters from the register block
  typedef struct packed {
    logic [7:0]      ack_count;
    logic [23:0]     ack_timeout_ns;
    logic [23:0]     reorder_window_ns;
    logic [23:0]     rto_min_ns;
    logic [23:0]     probe_min_ns;
    logic [RETX_W-1:0] retx_limit;
    logic [23:0]     lost_nack_timeout_ns;
    logic [31:0]     reclaim_timeout_ns;
    logic [POOL_W:0] desc_req_reserve;
    logic [POOL_W:0] itt_push_reserve;
    logic [POOL_W:0] ttt_order_reserve;
  } params_t;

  // Inter-unit events
  typedef struct packed {
    conn_t conn;
    logic  ack;
  } wake_t;

  // Timer requests carry the cycle count at which they were queued, so the requests of one
  // timer reach the wheel in the order of the locks under which they were decided
  localparam int ORDER_W = 16;

  typedef logic [ORDER_W-1:0] order_t;

  typedef struct packed {
    order_t    order;
    timer_id_t id;
    logic      cancel;
    time_t     deadline;
  } arm_t;

  typedef enum logic [3:0] {
    EQ_RETRY_LIMIT = 4'd1,
    EQ_RECLAIMED = 4'd2,
    EQ_RESYNC_SENT = 4'd3,
    EQ_RESYNC_RECEIVED = 4'd4,
    EQ_RESYNC_FAILED = 4'd5
  } errq_code_e;

  typedef struct packed {
    errq_code_e code;
    conn_t      conn;
    psn_t       psn;
    rsn_t       rsn;
    t1_t        stamp;
  } errq_entry_t;

  // Counter events, one pulse per occurrence
  typedef enum int {
    CNT_RX_DROP_NO_SLOT = 0,
    CNT_RX_DROP_NO_TTT = 1,
    CNT_RX_DROP_BAD_CONN = 2,
    CNT_RX_DROP_ORDER = 3,
    CNT_RX_DUPLICATE = 4,
    CNT_RX_OUT_OF_WINDOW = 5,
    CNT_STALE_ANSWER = 6,
    CNT_RETRANSMIT = 7,
    CNT_NACK_SENT = 8,
    CNT_NACK_RECEIVED = 9,
    CNT_RESYNC_SENT = 10,
    CNT_RESYNC_RECEIVED = 11,
    CNT_TX_PACKETS = 12,
    CNT_RX_PACKETS = 13,
    CNT_STALE_RATE = 14,
    CNT_STALE_TIMER = 15
  } counter_e;
  localparam int NUM_COUNTERS = 16;
  typedef logic [NUM_COUNTERS-1:0] cnt_evt_t;

endpackage
