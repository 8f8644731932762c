// Receive processor types

package isz_rx_pkg;

  import isz_pkg::*;

  localparam int TTT_LINKS = 4;

  // Output slots an event may fill
  typedef struct packed {
    logic dlv;
    logic cpl;
    logic held;
    logic fu;
    logic rue;
    logic wake;
    logic arm;
    logic reclaim;
  } rx_need_t;

  // Received header with the arithmetic that needs no context
  typedef struct packed {
    pkt_type_e     ptype;
    conn_t         conn;
    beat_t         hdr;
    hdr_eack_ext_t ext;
    time_t         rx_time;
    time_t         ack_deadline;
    time_t         reclaim_deadline;
    t1_t           rtt_partial;
    logic [31:0]   delay_ns;
    rx_need_t      need;
  } rx_evt_t;

  // Header fields that place a packet in its window
  typedef struct packed {
    pkt_type_e             ptype;
    conn_t                 conn;
    logic                  retry;
    psn_t                  psn;
    logic                  req_window;
    code_t                 code;
    nack_kind_e            nack_kind;
    logic [WIRE_IDX_W-1:0] itt_idx;
    psn_t                  rcv_base;
    psn_t                  ack_base;
    psn_t                  req_base;
    logic [31:0]           residence;
    t1_t                   rtt_partial;
    logic [31:0]           delay_ns;
  } rx_key_t;

  // Context fields that place a packet in its window
  typedef struct packed {
    ctx_rwin_t   rwin;
    psn_t        peer_rcv_base;
    psn_t        peer_ack_base;
    psn_t        peer_req_base;
    logic [23:0] srtt;
  } rx_place_t;

  // Window position and context arithmetic of one event
  typedef struct packed {
    logic        req_window;
    logic        below;
    logic        over;
    logic        received;
    logic        acked;
    logic        in_order;
    logic [6:0]  rcv_offset;
    logic [6:0]  ack_offset;
    logic        itt_read;
    logic        itt_in_range;
    logic        ttt_read;
    logic        pull_resync;
    psn_t        rcv_delta;
    psn_t        ack_delta;
    psn_t        req_delta;
    logic [31:0] rtt_sample;
    logic [24:0] srtt_delta;
    time_t       rnr_deadline;
  } rx_cls_t;

  typedef struct packed {
    logic                  valid;
    pidx_t                 idx;
    logic [TTT_GROUPS-1:0] mask;
    ttt_t                  data;
  } ttt_write_t;

  typedef struct packed {
    logic                  valid;
    pidx_t                 idx;
    logic [ITT_GROUPS-1:0] mask;
    itt_t                  data;
  } itt_write_t;

  // Write of one link field, the group named by the mask
  typedef struct packed {
    logic                  valid;
    pidx_t                 idx;
    logic [TTT_GROUPS-1:0] mask;
    pidx_t                 link;
  } ttt_link_t;

  typedef struct packed {
    logic                  valid;
    pidx_t                 idx;
    logic [ITT_GROUPS-1:0] mask;
    pidx_t                 link;
  } itt_link_t;

  // Rate event fields taken from the packet
  typedef struct packed {
    rue_kind_e   kind;
    logic [15:0] acked;
    t1_t         t1;
    t1_t         rx_time;
    logic [31:0] residence;
  } rx_sample_t;

  // Everything one event changes
  typedef struct packed {
    ctx_t                      ctx;
    seg_mask_t                 mask;
    ttt_write_t                ttt_entry;
    ttt_link_t [TTT_LINKS-1:0] ttt_links;
    itt_write_t                itt_entry;
    itt_link_t                 itt_link;
    logic                      map_write;
    logic                      map_req_window;
    psn_t                      map_psn;
    pidx_t                     map_idx;
    logic                      ttt_take;
    logic                      ttt_free;
    pidx_t                     ttt_free_idx;
    logic                      dlv_valid;
    ulp_dlv_t                  dlv;
    logic                      cpl_valid;
    ulp_cpl_t                  cpl;
    logic                      held_valid;
    logic                      fu_valid;
    isz_loss_pkg::fu_note_t    fu_note;
    logic                      rue_valid;
    rx_sample_t sample;
    logic                      wake_valid;
    logic                      wake_ack;
    logic                      arm_valid;
    timer_kind_e               arm_kind;
    time_t                     arm_deadline;
    logic                      reclaim_arm;
    time_t                     reclaim_deadline;
    cnt_evt_t                  cnt;
    logic                      errq_valid;
    errq_entry_t               errq;
  } rx_act_t;

endpackage
