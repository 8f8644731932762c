// Transmit scheduler types

package isz_tx_pkg;

  import isz_pkg::*;

  // Events in flight, equal to the locks one context port may hold
  localparam int EVENTS = 4;
  localparam int EVENT_W = 2;

  // Arrays above this size sit in RAM macros
  localparam int MACRO_MIN_BITS = 1024;

  // Pacing margins in ns
  localparam int PACE_LEAD_NS = 128;
  localparam int SPLICE_LEAD_NS = 128;

  // A stored pacing time further ahead than this is left over from an
  // earlier rate and is replaced by the current time.
  localparam int PACE_AHEAD_W = 25;

  // Output buffers in beats
  localparam int DIRECT_DEPTH = 8;
  localparam int RELEASE_DEPTH = 16;

  // Outcome of a transmit event for the membership of its class
  typedef enum logic [2:0] {
    FIN_REQUEUE   = 3'd0,
    FIN_CALENDAR  = 3'd1,
    FIN_POOL_DATA = 3'd2,
    FIN_POOL_REQ  = 3'd3,
    FIN_DROP      = 3'd4
  } finish_e;

  // Rate table entry, written only by rate results
  typedef struct packed {
    logic  valid;
    gen_t  gen;
    logic  paced;
    cwnd_t cwnd;
    pace_t interval;
  } rate_t;

  // Next pacing time, written as a header goes on the stream
  typedef struct packed {
    gen_t gen;
    t1_t  due;
  } pace_next_t;

  // Rate result as the table takes it
  typedef struct packed {
    conn_t conn;
    rate_t rate;
  } rate_result_t;

  typedef enum logic [2:0] {
    ACK_NONE        = 3'd0,
    ACK_NACK_OOW    = 3'd1,
    ACK_NACK_ORDER  = 3'd2,
    ACK_NACK_NONE   = 3'd3,
    ACK_NACK_CURSOR = 3'd4,
    ACK_BITMAP      = 3'd5,
    ACK_QUERY       = 3'd6,
    ACK_NACK_HEAD   = 3'd7
  } ack_path_e;

  typedef enum logic [2:0] {
    DATA_NONE      = 3'd0,
    DATA_PACED     = 3'd1,
    DATA_RETX      = 3'd2,
    DATA_PULL_DATA = 3'd3,
    DATA_QUEUES    = 3'd4,
    DATA_PROBE     = 3'd5
  } data_path_e;

  // Send queue read next to the RNR queue head
  typedef enum logic [1:0] {
    CAND_NONE     = 2'd0,
    CAND_PULL_REQ = 2'd1,
    CAND_PUSH     = 2'd2
  } candidate_e;

  // Context of one event, taken at the grant
  typedef struct packed {
    ctx_ctl_t   ctl;
    ctx_snd_t   snd;
    ctx_txn_t   txn;
    ctx_rcv_t   rcv;
    ctx_rwin_t  rwin;
    psn_t       peer_ack_base;
    receipt_t   peer_receipt;
    psn_t       data_used;
    psn_t       request_used;
    psn_t       unreported;
    logic [7:0] reported;
  } event_ctx_t;

  // Choice made before the pool reads
  typedef struct packed {
    ack_path_e  ack_path;
    data_path_e data_path;
    candidate_e candidate;
    logic       rnr_read;
    logic       window_blocked;
    logic       cwnd_blocked;
    logic       reserve_blocked;
    logic       paced;
    logic       held;
    logic       distant;
    t1_t        release_time;
    pace_t      interval;
  } plan_t;

  // Event handed from the read stage to the build stage
  typedef struct packed {
    logic               ack;
    logic [EVENT_W-1:0] tag;
    conn_t              conn;
    event_ctx_t         ctx;
    plan_t              plan;
  } build_req_t;

  // Beat queued for the transmit stream
  typedef struct packed {
    beat_t       data;
    logic        last;
    logic [63:0] user;
  } tx_beat_t;

  // Paced header waiting for its time
  typedef struct packed {
    gen_t        gen;
    beat_t       data;
    logic [63:0] user;
    t1_t         due;
    conn_t       conn;
    pace_t       interval;
  } tx_paced_t;

  // Earliest time of a connection's next paced header, set as one leaves
  typedef struct packed {
    gen_t gen;
    logic valid;
    t1_t  earliest;
  } depart_t;

endpackage
