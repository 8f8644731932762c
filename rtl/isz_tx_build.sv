// Transmit header build and commit

module isz_tx_build #(
    localparam int TAG_W = isz_tx_pkg::EVENT_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  isz_pkg::time_t                                    now,
    // Only the request reserve, the loss timeouts and retx_limit of params are read
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::params_t                                  params,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              build_valid,
    output logic                                              build_take,
    input  isz_tx_pkg::build_req_t                            build_req,
    // The entries come from narrow buffers, without the RSN-list link of build_rnr and
    // build_candidate or the list links and the static fields of build_ttt that are not sent
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::itt_t                                     build_rnr,
    input  isz_pkg::itt_t                                     build_candidate,
    input  isz_pkg::ttt_t                                     build_ttt,
    // verilator lint_on UNUSEDSIGNAL
    input  isz_pkg::desc_t                                    build_desc,
    input  isz_pkg::nack_end_t     [    isz_pkg::NACK_ENDS-1:0] nack_ends,
    input  logic                                              desc_alloc_valid,
    output logic                                              desc_alloc_ready,
    input  isz_pkg::pidx_t                                    desc_alloc_idx,
    input  logic                   [       isz_pkg::POOL_W:0] desc_level,
    output logic                                              itt_write_valid,
    input  logic                                              itt_write_accept,
    output isz_pkg::pidx_t                                    itt_write_idx,
    output isz_pkg::itt_t                                     itt_write_data,
    output logic                                              ttt_write_valid,
    input  logic                                              ttt_write_accept,
    output isz_pkg::pidx_t                                    ttt_write_idx,
    output isz_pkg::ttt_t                                     ttt_write_data,
    output logic                                              desc_write_valid,
    input  logic                                              desc_write_accept,
    output isz_pkg::pidx_t                                    desc_write_idx,
    output logic                   [isz_pkg::DESC_GROUPS-1:0] desc_write_mask,
    output isz_pkg::desc_t                                    desc_write_data,
    output logic                                              arm_push,
    output isz_pkg::arm_t                                     arm_entry,
    output logic                                              direct_valid,
    output isz_tx_pkg::tx_beat_t                              direct_beat,
    output logic                                              paced_valid,
    output isz_tx_pkg::tx_paced_t                             paced_beat,
    output logic                                              settle_valid,
    output logic                   [                     1:0] settle_direct,
    output logic                                              settle_release,
    output logic                                              settle_arm,
    output logic                                              enter_valid,
    output isz_pkg::conn_t                                    enter_conn,
    output logic                                              far_valid,
    output isz_pkg::conn_t                                    far_conn,
    output logic                                              rel_valid,
    output isz_pkg::conn_t                                    rel_conn,
    output isz_pkg::seg_mask_t                                rel_mask,
    output isz_pkg::ctx_t                                     rel_ctx,
    output logic                                              finish_valid,
    input  logic                                              finish_ready,
    output logic                                              finish_ack,
    output logic                   [               TAG_W-1:0] finish_tag,
    output isz_tx_pkg::finish_e                               finish_outcome,
    output isz_pkg::t1_t                                      finish_due,
    output isz_pkg::gen_t                                     finish_gen,
    output isz_pkg::cnt_evt_t                                 cnt,
    output logic                                              errq_valid,
    output isz_pkg::errq_entry_t                              errq
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam logic [DESC_GROUPS-1:0] DESC_ALL = '1;
  localparam logic [DESC_GROUPS-1:0] DESC_NEXT = DESC_GROUPS'(1) << DESC_G_NEXT;
  localparam logic [DESC_GROUPS-1:0] DESC_DYN = DESC_GROUPS'(1) << DESC_G_DYN;
  localparam logic [DESC_GROUPS-1:0] DESC_MOVE = DESC_NEXT | DESC_DYN;

  function automatic list_t list_pop(list_t list, pidx_t next);
    list_t popped;
    popped = list;
    if (list.head == list.tail) popped.valid = 1'b0;
    else popped.head = next;
    return popped;
  endfunction

  // The old tail of list is replaced, not read
  // verilator lint_off UNUSEDSIGNAL
  function automatic list_t list_append(list_t list, pidx_t idx);
    // verilator lint_on UNUSEDSIGNAL
    list_t appended;
    appended.head  = list.valid ? list.head : idx;
    appended.tail  = idx;
    appended.valid = 1'b1;
    return appended;
  endfunction

  // Header of a data-class packet, as rebuilt from its descriptor. A resync
  // carries the type of the packet it closes in code. Loss recovery turns a
  // descriptor into a resync by writing PT_RESYNC over its type and marks
  // closed pull data with the retry bit, so the type is rebuilt from those.
  // The link of desc is not part of the header
  // verilator lint_off UNUSEDSIGNAL
  function automatic hdr_data_t data_header(desc_t desc, logic [WIRE_CONN_W-1:0] peer, conn_t conn);
    // verilator lint_on UNUSEDSIGNAL
    hdr_data_t header;
    header            = '0;
    header.dst_conn   = peer;
    header.src_conn   = WIRE_CONN_W'(conn);
    header.psn        = desc.st.psn;
    header.rsn        = desc.st.rsn;
    header.itt_idx    = WIRE_IDX_W'(desc.st.itt_idx);
    header.t1         = desc.dyn.send_t1;
    header.req_window = desc.st.req_window;
    if (desc.dyn.resync) begin
      header.ptype = PT_RESYNC;
      if (desc.st.req_window) header.code = code_t'(PT_PULL_REQ);
      else if (desc.st.ptype == PT_PULL_DATA || (desc.st.ptype == PT_RESYNC && desc.dyn.retry))
        header.code = code_t'(PT_PULL_DATA);
      else header.code = code_t'(PT_PUSH);
    end else begin
      header.ptype   = desc.st.ptype;
      header.retry   = desc.dyn.retry;
      header.attempt = desc.dyn.attempt;
      header.length  = WIRE_LEN_W'(desc.st.length);
      header.handle  = desc.st.handle;
      header.code    = desc.st.ptype == PT_PULL_DATA ? desc.st.code : '0;
    end
    return header;
  endfunction

  // Payload handle and length for the packet builder, which needs only three fields of header
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [63:0] data_user(hdr_data_t header);
    // verilator lint_on UNUSEDSIGNAL
    logic carries;
    carries = header.ptype == PT_PUSH || header.ptype == PT_PULL_DATA;
    return {3'b000, carries ? len_t'(header.length) : len_t'(0), header.handle};
  endfunction

  // Decision inputs
  build_req_t req;
  // The window sums at the end of ctx serve the plan stage only
  // verilator lint_off UNUSEDSIGNAL
  event_ctx_t ctx;
  // verilator lint_on UNUSEDSIGNAL
  plan_t      plan;
  t1_t        now_low;
  logic       active;

  assign req     = build_req;
  assign ctx     = req.ctx;
  assign plan    = req.plan;
  assign now_low = now[T1_W-1:0];
  assign active  = ctx.ctl.state == CONN_ACTIVE;

  // Decision results, registered into the commit stage
  typedef struct packed {
    finish_e                outcome;
    t1_t                    due;
    seg_mask_t              mask;
    ctx_snd_t               snd;
    ctx_txn_t               txn;
    ctx_rcv_t               rcv;
    logic                   send;
    logic                   two_beats;
    logic                   paced;
    t1_t                    release_time;
    pace_t                  interval;
    beat_t                  beat0;
    beat_t                  beat1;
    logic [63:0]            user;
    logic                   itt_write;
    pidx_t                  itt_idx;
    itt_dyn_t               itt_dyn;
    logic                   ttt_write;
    pidx_t                  ttt_idx;
    ttt_dyn_t               ttt_dyn;
    logic                   entry_write;
    pidx_t                  entry_idx;
    logic [DESC_GROUPS-1:0] entry_mask;
    desc_t                  entry;
    logic                   link_write;
    pidx_t                  link_idx;
    logic                   arm;
    logic                   arm_rnr;
    logic [T1_W:0]          deadline_low;
    logic [TIME_W-T1_W-1:0] now_high;
    cnt_evt_t               cnt;
  } commit_t;

  commit_t   d;

  // ACK-class choice
  hdr_data_t nack;
  hdr_ack_t  ack_header;
  logic      ack_more;
  logic      far_wait;

  always_comb begin
    nack = '0;
    nack.ptype = PT_NACK;
    nack.dst_conn = ctx.ctl.peer_conn;
    nack.src_conn = WIRE_CONN_W'(req.conn);

    ack_header = '0;
    ack_header.ptype = (ctx.rwin.rcv_bitmap | ctx.rwin.ack_bitmap) == '0 ? PT_BACK : PT_EACK;
    ack_header.retry_valid = ctx.rcv.retry_valid;
    ack_header.retry_attempt = ctx.rcv.retry_valid ? ctx.rcv.retry_attempt : '0;
    ack_header.dst_conn = ctx.ctl.peer_conn;
    ack_header.src_conn = WIRE_CONN_W'(req.conn);
    ack_header.rcv_base = ctx.rwin.rcv_base;
    ack_header.ack_base = ctx.rwin.ack_base;
    ack_header.req_base = ctx.rwin.req_base;
    ack_header.echo_t1 = ctx.rcv.echo_t1;
    ack_header.residence = ctx.rcv.echo_rx_time;
    ack_header.retry_psn = ctx.rcv.retry_valid ? ctx.rcv.retry_psn : '0;
    ack_header.req_bitmap = ctx.rwin.req_bitmap;

    case (plan.ack_path)
      ACK_NACK_OOW: begin
        nack.nack_kind  = NK_OUT_OF_WINDOW;
        nack.psn        = ctx.rcv.oow_psn;
        nack.req_window = ctx.rcv.oow_req;
      end
      ACK_NACK_ORDER: begin
        nack.nack_kind  = NK_ORDER_WAIT;
        nack.psn        = ctx.rcv.order_wait_psn;
        nack.req_window = ctx.rcv.order_wait_req;
        nack.rsn        = ctx.rcv.order_wait_rsn;
        nack.itt_idx    = WIRE_IDX_W'(ctx.rcv.order_wait_itt);
        nack.attempt    = ctx.rcv.order_wait_attempt;
        nack.code       = ctx.rcv.order_wait_code;
      end
      ACK_NACK_NONE: begin
        nack.nack_kind = NK_NONE_PENDING;
        nack.psn       = ctx.rwin.ack_base;
      end
      ACK_NACK_CURSOR, ACK_NACK_HEAD: begin
        nack.nack_kind = build_ttt.dyn.nack_kind;
        nack.psn       = build_ttt.st.psn;
        nack.rsn       = build_ttt.st.rsn;
        nack.itt_idx   = WIRE_IDX_W'(build_ttt.st.itt_idx);
        nack.attempt   = build_ttt.st.attempt;
        nack.code      = build_ttt.dyn.nack_kind == NK_CIE ? build_ttt.dyn.code : '0;
        nack.delay     = build_ttt.dyn.nack_kind == NK_RNR ? build_ttt.dyn.delay : '0;
      end
      ACK_QUERY: begin
        nack.ptype = PT_NACK_QUERY;
        nack.psn   = ctx.peer_ack_base;
      end
      default: ;
    endcase
  end

  // Data-class choice
  logic  rnr_time;
  logic  rnr_resync;
  logic  rnr_due;
  logic  rnr_live;
  logic  rnr_discard;
  logic  rnr_send;
  logic  rnr_waiting;
  logic  candidate_send;
  logic  need_entry;
  logic  entry_ok;
  logic  pool_data_blocked;
  logic  pool_req_blocked;
  desc_t new_entry;
  pidx_t new_idx;
  pidx_t candidate_idx;
  psn_t  next_psn_plus;
  psn_t  next_req_psn_plus;

  // Wait for the due time of an RNR retry only
  assign rnr_time = t1_before_eq(build_rnr.dyn.due, now_low);
  assign rnr_resync = build_rnr.dyn.state == ITT_RESYNC_WAIT ||
      build_rnr.dyn.state == ITT_RESYNC_REPORTED;
  assign rnr_due = rnr_resync || rnr_time;
  assign rnr_live = build_rnr.dyn.state == ITT_RNR_WAIT || rnr_resync;
  assign rnr_discard = plan.data_path == DATA_QUEUES && plan.rnr_read && !rnr_live;
  assign rnr_waiting = plan.data_path == DATA_QUEUES && plan.rnr_read && rnr_live && !rnr_due;
  assign candidate_idx = plan.candidate == CAND_PULL_REQ ? ctx.txn.pull_q.head : ctx.txn.push_q.head;
  assign next_psn_plus = ctx.snd.next_psn + 1'b1;
  assign next_req_psn_plus = ctx.snd.next_req_psn + 1'b1;
  assign new_idx = desc_alloc_idx;

  always_comb begin
    rnr_send          = 1'b0;
    candidate_send    = 1'b0;
    need_entry        = 1'b0;
    entry_ok          = desc_alloc_valid;
    pool_data_blocked = 1'b0;
    pool_req_blocked  = 1'b0;

    if (!req.ack && plan.data_path == DATA_PULL_DATA) begin
      need_entry        = 1'b1;
      pool_data_blocked = !desc_alloc_valid;
    end else if (!req.ack && plan.data_path == DATA_QUEUES) begin
      if (plan.rnr_read && rnr_live && rnr_due) begin
        need_entry        = 1'b1;
        rnr_send          = desc_alloc_valid;
        pool_data_blocked = !desc_alloc_valid;
      end else if (plan.candidate == CAND_PULL_REQ) begin
        need_entry       = 1'b1;
        entry_ok         = desc_alloc_valid && desc_level > params.desc_req_reserve;
        candidate_send   = entry_ok;
        pool_req_blocked = !entry_ok;
      end else if (plan.candidate == CAND_PUSH) begin
        need_entry        = 1'b1;
        candidate_send    = desc_alloc_valid;
        pool_data_blocked = !desc_alloc_valid;
      end
    end
  end

  // Stamp a held packet with its pacing time, which can be up to the pacing
  // lead ahead of now, so its T1 follows the departures and not the decisions
  t1_t send_t1;

  assign send_t1 = plan.held ? plan.release_time : now_low;

  // New descriptor of a first send, an RNR retry or a resync
  always_comb begin
    new_entry             = '0;
    new_entry.st.conn     = req.conn;
    new_entry.dyn.send_t1 = send_t1;
    if (plan.data_path == DATA_PULL_DATA) begin
      new_entry.st.ptype   = PT_PULL_DATA;
      new_entry.st.psn     = ctx.snd.next_psn;
      new_entry.st.rsn     = build_ttt.st.rsn;
      new_entry.st.handle  = build_ttt.dyn.code != '0 ? handle_t'(0) : build_ttt.dyn.reply_handle;
      new_entry.st.length  = build_ttt.dyn.code != '0 ? len_t'(0) : build_ttt.dyn.reply_length;
      new_entry.st.itt_idx = build_ttt.st.itt_idx;
      new_entry.st.ttt_idx = ctx.txn.pull_data_q.head;
      new_entry.st.code    = build_ttt.dyn.code;
    end else if (rnr_send) begin
      new_entry.st.ptype   = PT_PUSH;
      new_entry.st.psn     = build_rnr.dyn.psn;
      new_entry.st.rsn     = build_rnr.st.rsn;
      new_entry.st.handle  = build_rnr.st.handle;
      new_entry.st.length  = build_rnr.st.length;
      new_entry.st.itt_idx = ctx.txn.rnr_q.head;
      if (build_rnr.dyn.state == ITT_RNR_WAIT) begin
        new_entry.dyn.attempt = build_rnr.dyn.attempt + 1'b1;
        new_entry.dyn.retry   = 1'b1;
      end else begin
        new_entry.dyn.attempt     = build_rnr.dyn.attempt;
        new_entry.dyn.resync      = 1'b1;
        new_entry.dyn.resync_sent = 1'b1;
      end
    end else begin
      new_entry.st.ptype = plan.candidate == CAND_PULL_REQ ? PT_PULL_REQ : PT_PUSH;
      new_entry.st.psn = plan.candidate == CAND_PULL_REQ ? ctx.snd.next_req_psn : ctx.snd.next_psn;
      new_entry.st.rsn = build_candidate.st.rsn;
      new_entry.st.req_window = plan.candidate == CAND_PULL_REQ;
      new_entry.st.handle = build_candidate.st.handle;
      new_entry.st.length = build_candidate.st.length;
      new_entry.st.itt_idx = candidate_idx;
    end
  end

  // Give a retransmission its new send time
  desc_t moved;
  logic  waiting;
  logic  ending;
  logic  receipted;
  logic  answered;
  logic  retx_kept;
  logic  probe_send;

  // Resend a push copy only while its transaction entry, read after the descriptor, still waits
  // for the acknowledgement of that attempt. An RNR or ending NACK moves the entry on when it is
  // decided, and an entry freed since then names another RSN or state.
  assign waiting = build_candidate.st.conn == req.conn &&
      build_candidate.st.rsn == build_desc.st.rsn && build_candidate.dyn.state == ITT_SENT &&
      build_candidate.dyn.psn == build_desc.st.psn &&
      build_candidate.dyn.attempt == build_desc.dyn.attempt;

  // Keep back as well a copy named by an ending NACK that the receive processor has taken but
  // not yet decided. This event may hold the lock ahead of that NACK, so its context cannot
  // show it. The RSN keeps a late NACK from holding a copy of the push that reused its entry.
  always_comb begin
    ending = 1'b0;
    for (int i = 0; i < NACK_ENDS; i++) begin
      if (nack_ends[i].valid && nack_ends[i].conn == req.conn &&
          nack_ends[i].itt_idx == build_desc.st.itt_idx && nack_ends[i].rsn == build_desc.st.rsn)
        ending = 1'b1;
    end
  end

  // Keep back as well a copy that the latest retry receipt shows answered, as loss recovery would
  // find it received. A receipt walk reads only the first eight entries of the retransmit list,
  // so such a copy can be left on it.
  assign receipted = ctx.peer_receipt.valid && ctx.peer_receipt.psn == build_desc.st.psn &&
      ctx.peer_receipt.attempt >= build_desc.dyn.attempt;

  assign answered = build_desc.st.ptype == PT_PUSH && !build_desc.dyn.resync &&
      (!waiting || ending || receipted);
  assign retx_kept = plan.data_path == DATA_RETX && answered;
  assign probe_send = !build_desc.dyn.order_hold && build_desc.dyn.retx_count < params.retx_limit &&
      !answered;

  always_comb begin
    moved                 = build_desc;
    moved.dyn.send_t1     = send_t1;
    moved.dyn.on_retx     = 1'b0;
    moved.dyn.order_hold  = 1'b0;
    moved.dyn.resync_sent = build_desc.dyn.resync;
    moved.next            = '0;
  end

  // Arm the retransmit timer at a send. A send to an empty list arms the earlier of rto_min_ns and
  // probe_min_ns, which the walk at that time refines, unless the lost-NACK time that the last
  // walk armed comes first. Behind packets in flight it arms only when the last walk armed no
  // probe, and then for now, so that a walk finds the probe time of the new tail.
  logic [23:0] send_wait;
  logic [23:0] nack_lead;
  t1_t         nack_ref;
  logic        trailing;
  logic        nack_first;
  logic        send_arm;

  always_ff @(posedge clk) begin
    send_wait <= params.rto_min_ns < params.probe_min_ns ? params.rto_min_ns : params.probe_min_ns;
    nack_lead <= params.lost_nack_timeout_ns > send_wait ? params.lost_nack_timeout_ns - send_wait :
        '0;
    nack_ref <= now_low - t1_t'(nack_lead);
  end

  assign trailing = ctx.data_used != ctx.unreported;

  // The reference lags now by a cycle, so a lost-NACK time within a cycle of the send's own
  // deadline gives way to it
  assign nack_first = t1_before_eq(ctx.snd.last_ack_time, nack_ref);
  assign send_arm = ctx.snd.send_order.valid ? !ctx.snd.retx_timer_armed :
      !(ctx.snd.retx_timer_armed && trailing && nack_first);

  // Put the decision together
  always_comb begin
    d              = '0;
    d.outcome      = FIN_DROP;
    d.snd          = ctx.snd;
    d.txn          = ctx.txn;
    d.rcv          = ctx.rcv;
    d.paced        = plan.held;
    d.release_time = plan.release_time;
    d.interval     = plan.interval;
    d.deadline_low = {1'b0, now_low} + (ctx.snd.send_order.valid ? '0 : (T1_W + 1)'(send_wait));
    d.now_high     = now[TIME_W-1:T1_W];
    ack_more       = 1'b0;
    far_wait       = 1'b0;

    if (req.ack) begin
      // Send one ACK-class packet and clear what it covers
      d.paced = 1'b0;
      d.beat0 = beat_t'(nack);
      d.send  = plan.ack_path != ACK_NONE;
      case (plan.ack_path)
        ACK_NACK_OOW:   d.rcv.oow_owed = 1'b0;
        ACK_NACK_ORDER: d.rcv.order_wait_owed = 1'b0;
        ACK_NACK_NONE: begin
          d.rcv.none_pending_owed = 1'b0;
          d.rcv.head_nack_owed    = ctx.rcv.head_nack_owed && ctx.rcv.nack.valid;
        end
        ACK_NACK_HEAD:  d.rcv.head_nack_owed = 1'b0;
        ACK_NACK_CURSOR: begin
          d.rcv.nack_cursor       = build_ttt.nack_next;
          d.rcv.nack_cursor_valid = ctx.rcv.nack_cursor != ctx.rcv.nack.tail;
          d.ttt_write             = 1'b1;
          d.ttt_idx               = ctx.rcv.nack_cursor;
          d.ttt_dyn               = build_ttt.dyn;
          d.ttt_dyn.nack_sent     = 1'b1;
        end
        ACK_BITMAP: begin
          d.beat0               = beat_t'(ack_header);
          d.beat1               = beat_t'({ctx.rwin.rcv_bitmap, ctx.rwin.ack_bitmap});
          d.two_beats           = ack_header.ptype == PT_EACK;
          d.rcv.ack_owed        = 1'b0;
          d.rcv.unacked         = '0;
          d.rcv.ack_timer_armed = 1'b0;
          d.rcv.retry_valid     = 1'b0;
        end
        ACK_QUERY:      d.snd.query_pending = 1'b0;
        default:        if (active) d.rcv.ack_timer_armed = 1'b0;
      endcase

      ack_more = d.rcv.oow_owed || d.rcv.order_wait_owed || d.rcv.none_pending_owed ||
                 d.rcv.nack_cursor_valid || d.rcv.head_nack_owed || d.rcv.ack_owed ||
                 d.rcv.unacked != '0 || d.snd.query_pending;
      d.outcome = active && ack_more ? FIN_REQUEUE : FIN_DROP;
      d.mask[SEG_RCV] = d.rcv != ctx.rcv;
      d.mask[SEG_SND] = d.snd != ctx.snd;

      d.cnt[CNT_TX_PACKETS] = d.send;
      d.cnt[CNT_NACK_SENT] = plan.ack_path inside {ACK_NACK_OOW, ACK_NACK_ORDER, ACK_NACK_NONE,
                                                    ACK_NACK_CURSOR, ACK_NACK_HEAD};
    end else begin
      case (plan.data_path)
        // Move a copy kept back to the send order unsent, where a walk frees it once reported
        DATA_RETX: begin
          d.send        = !answered;
          d.entry_write = 1'b1;
          d.entry_idx   = ctx.snd.retx.head;
          d.entry_mask  = DESC_MOVE;
          d.entry       = moved;
          d.snd.retx    = list_pop(ctx.snd.retx, build_desc.next);
          if (!answered) begin
            d.beat0                = beat_t'(data_header(moved, ctx.ctl.peer_conn, req.conn));
            d.user                 = data_user(data_header(moved, ctx.ctl.peer_conn, req.conn));
            d.cnt[CNT_RETRANSMIT]  = 1'b1;
            d.cnt[CNT_RESYNC_SENT] = build_desc.dyn.resync;
          end else if (build_desc.dyn.retx_count != '0) begin
            // Take back the resend that loss recovery counted when it found the copy lost
            d.entry.dyn.retx_count = build_desc.dyn.retx_count - 1'b1;
          end
        end
        // Resend the send-order tail where it stands, so the list stays in send order. A held
        // copy waits for its hold to end, a copy at the limit is left to the timeout, and a copy
        // kept back is left to the walk of its NACK.
        DATA_PROBE: begin
          d.snd.probe_pending = 1'b0;
          if (probe_send) begin
            d.send                 = 1'b1;
            d.entry_write          = 1'b1;
            d.entry_idx            = ctx.snd.send_order.tail;
            d.entry_mask           = DESC_DYN;
            d.entry                = moved;
            d.entry.dyn.retx_count = build_desc.dyn.retx_count + 1'b1;
            d.beat0                = beat_t'(data_header(moved, ctx.ctl.peer_conn, req.conn));
            d.user                 = data_user(data_header(moved, ctx.ctl.peer_conn, req.conn));
            d.cnt[CNT_RETRANSMIT]  = 1'b1;
            d.cnt[CNT_RESYNC_SENT] = build_desc.dyn.resync;
            d.cnt[CNT_TX_PACKETS]  = 1'b1;
          end
        end
        DATA_PULL_DATA: begin
          if (!pool_data_blocked) begin
            d.send             = 1'b1;
            d.snd.next_psn     = next_psn_plus;
            d.txn.pull_data_q  = list_pop(ctx.txn.pull_data_q, build_ttt.work_next);
            d.ttt_write        = 1'b1;
            d.ttt_idx          = ctx.txn.pull_data_q.head;
            d.ttt_dyn          = build_ttt.dyn;
            d.ttt_dyn.state    = TTT_PULL_SENT;
            d.ttt_dyn.desc_idx = new_idx;
          end
        end
        DATA_QUEUES: begin
          if (rnr_discard || rnr_send) begin
            d.txn.rnr_q = list_pop(ctx.txn.rnr_q, build_rnr.q_next);
          end
          if (rnr_send) begin
            d.send             = 1'b1;
            d.itt_write        = 1'b1;
            d.itt_idx          = ctx.txn.rnr_q.head;
            d.itt_dyn          = build_rnr.dyn;
            d.itt_dyn.desc_idx = new_idx;
            if (build_rnr.dyn.state == ITT_RNR_WAIT) begin
              d.itt_dyn.state   = ITT_SENT;
              d.itt_dyn.attempt = build_rnr.dyn.attempt + 1'b1;
            end else begin
              // The completion walk frees an entry it has already reported without a second report
              d.itt_dyn.state        = build_rnr.dyn.state == ITT_RESYNC_REPORTED ? ITT_REPORTED :
                  ITT_COMPLETE;
              d.cnt[CNT_RESYNC_SENT] = 1'b1;
            end
          end else if (candidate_send) begin
            d.send             = 1'b1;
            d.itt_write        = 1'b1;
            d.itt_idx          = candidate_idx;
            d.itt_dyn          = build_candidate.dyn;
            d.itt_dyn.state    = ITT_SENT;
            d.itt_dyn.attempt  = '0;
            d.itt_dyn.desc_idx = new_idx;
            if (plan.candidate == CAND_PULL_REQ) begin
              d.itt_dyn.psn      = ctx.snd.next_req_psn;
              d.snd.next_req_psn = next_req_psn_plus;
              d.txn.pull_q       = list_pop(ctx.txn.pull_q, build_candidate.q_next);
            end else begin
              d.itt_dyn.psn  = ctx.snd.next_psn;
              d.snd.next_psn = next_psn_plus;
              d.txn.push_q   = list_pop(ctx.txn.push_q, build_candidate.q_next);
            end
          end
        end
        default: ;
      endcase

      // First sends take a new descriptor
      if (d.send && plan.data_path != DATA_RETX && plan.data_path != DATA_PROBE) begin
        d.entry_write = 1'b1;
        d.entry_idx   = new_idx;
        d.entry_mask  = DESC_ALL;
        d.entry       = new_entry;
        d.beat0       = beat_t'(data_header(new_entry, ctx.ctl.peer_conn, req.conn));
        d.user        = data_user(data_header(new_entry, ctx.ctl.peer_conn, req.conn));
      end

      // Append to the send order and arm the retransmit timer
      if ((d.send && plan.data_path != DATA_PROBE) || retx_kept) begin
        d.link_write           = ctx.snd.send_order.valid;
        d.link_idx             = ctx.snd.send_order.tail;
        d.snd.send_order       = list_append(ctx.snd.send_order, d.entry_idx);
        d.arm                  = send_arm;
        d.snd.retx_timer_armed = 1'b1;
        d.cnt[CNT_TX_PACKETS]  = d.send;
      end

      // Arm the RNR timer for a retry that is not yet due. The NACK armed it only for an empty
      // queue, so nothing else wakes the connection once an earlier retry has left the queue.
      if (!d.send && rnr_waiting) begin
        d.arm          = 1'b1;
        d.arm_rnr      = 1'b1;
        d.deadline_low = {build_rnr.dyn.due < now_low, build_rnr.dyn.due};
      end

      // Pick the outcome. A connection blocked on a window and on the pool is
      // dropped with tx_blocked set, because a parked connection ignores the
      // wake of the ACK that reopens the window. A connection whose pacing time
      // is too far for the calendar is dropped and marked far, so any wake
      // reaches it.
      if (d.send) begin
        d.outcome = !plan.paced ? FIN_REQUEUE : plan.distant ? FIN_DROP : FIN_CALENDAR;
        d.due     = plan.release_time + t1_t'(plan.interval);
        far_wait  = plan.paced && plan.distant;
      end else if (rnr_discard || retx_kept || plan.data_path == DATA_PROBE) begin
        // Look again after a probe or resend that sent nothing, because other data may wait
        d.outcome = FIN_REQUEUE;
      end else if (plan.data_path == DATA_PACED) begin
        d.outcome = plan.distant ? FIN_DROP : FIN_CALENDAR;
        d.due     = plan.release_time;
        far_wait  = plan.distant;
      end else if (plan.window_blocked || plan.cwnd_blocked || rnr_waiting) begin
        d.outcome        = FIN_DROP;
        d.snd.tx_blocked = plan.window_blocked || plan.cwnd_blocked || ctx.snd.tx_blocked;
      end else if (pool_data_blocked) begin
        d.outcome = FIN_POOL_DATA;
      end else if (pool_req_blocked || plan.reserve_blocked) begin
        d.outcome = FIN_POOL_REQ;
      end

      d.mask[SEG_SND] = d.snd != ctx.snd;
      d.mask[SEG_TXN] = d.txn != ctx.txn;
    end
  end

  // Commit stage
  logic    w_valid;
  logic    w_ack;
  logic [TAG_W-1:0] w_tag;
  conn_t   w_conn;
  gen_t    w_gen;
  // The write flags and counters are taken from d at the take, so their copies in w are not read
  // verilator lint_off UNUSEDSIGNAL
  commit_t w;
  // verilator lint_on UNUSEDSIGNAL
  logic    itt_pending;
  logic    ttt_pending;
  logic    entry_pending;
  logic    link_pending;
  logic    beat0_pending;
  logic    beat1_pending;
  logic    arm_pending;
  logic    committed;
  logic    finish_fire;
  logic    entry_issue;
  logic    link_issue;
  logic    itt_left;
  logic    ttt_left;
  logic    entry_left;
  logic    link_left;
  logic    beat_left;

  // Release in the cycle the last write is accepted, which the pools allow
  // because a write accepted in a cycle is seen by reads accepted from then on.
  assign itt_left = itt_pending && !itt_write_accept;
  assign ttt_left = ttt_pending && !ttt_write_accept;
  assign entry_left = entry_pending && !entry_issue;
  assign link_left = link_pending && !link_issue;
  assign beat_left = beat0_pending && beat1_pending;
  assign committed = w_valid && !itt_left && !ttt_left && !entry_left && !link_left && !beat_left;
  assign finish_fire = committed && finish_ready;
  assign build_take = build_valid && (!w_valid || finish_fire);

  assign desc_alloc_ready = build_take && need_entry && entry_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (build_take) begin
      w_valid <= 1'b1;
    end else if (finish_fire) begin
      w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (build_take) begin
      w_ack  <= req.ack;
      w_tag  <= req.tag;
      w_conn <= req.conn;
      w_gen  <= ctx.ctl.gen;
      w      <= d;
    end
  end

  // Track what is left to issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itt_pending   <= 1'b0;
      ttt_pending   <= 1'b0;
      entry_pending <= 1'b0;
      link_pending  <= 1'b0;
      beat0_pending <= 1'b0;
      beat1_pending <= 1'b0;
      arm_pending   <= 1'b0;
    end else if (build_take) begin
      itt_pending   <= d.itt_write;
      ttt_pending   <= d.ttt_write;
      entry_pending <= d.entry_write;
      link_pending  <= d.link_write;
      beat0_pending <= d.send;
      beat1_pending <= d.send && d.two_beats;
      arm_pending   <= d.arm;
    end else if (finish_fire) begin
      itt_pending   <= 1'b0;
      ttt_pending   <= 1'b0;
      entry_pending <= 1'b0;
      link_pending  <= 1'b0;
      beat0_pending <= 1'b0;
      beat1_pending <= 1'b0;
      arm_pending   <= 1'b0;
    end else begin
      if (itt_write_accept) itt_pending <= 1'b0;
      if (ttt_write_accept) ttt_pending <= 1'b0;
      if (entry_issue) entry_pending <= 1'b0;
      if (link_issue) link_pending <= 1'b0;
      if (beat0_pending) beat0_pending <= 1'b0;
      else if (beat1_pending) beat1_pending <= 1'b0;
      if (arm_pending) arm_pending <= 1'b0;
    end
  end

  // Issue pool writes
  assign itt_write_valid = w_valid && itt_pending;
  assign itt_write_idx   = w.itt_idx;

  always_comb begin
    itt_write_data     = '0;
    itt_write_data.dyn = w.itt_dyn;
    ttt_write_data     = '0;
    ttt_write_data.dyn = w.ttt_dyn;
  end

  assign ttt_write_valid  = w_valid && ttt_pending;
  assign ttt_write_idx    = w.ttt_idx;

  assign desc_write_valid = w_valid && (entry_pending || link_pending);
  assign desc_write_idx   = entry_pending ? w.entry_idx : w.link_idx;
  assign desc_write_mask  = entry_pending ? w.entry_mask : DESC_NEXT;
  assign entry_issue      = desc_write_accept && entry_pending;
  assign link_issue       = desc_write_accept && !entry_pending;

  always_comb begin
    desc_write_data = w.entry;
    if (!entry_pending) begin
      desc_write_data      = '0;
      desc_write_data.next = w.entry_idx;
    end
  end

  // Timer and output pushes, with their slots reserved at acquire
  assign arm_push = w_valid && arm_pending;
  assign arm_entry.order = '0;
  assign arm_entry.id = {w_conn, w.arm_rnr ? TK_RNR : TK_RETX};
  assign arm_entry.cancel = 1'b0;
  assign arm_entry.deadline = {
    w.now_high + (TIME_W - T1_W)'(w.deadline_low[T1_W]), w.deadline_low[T1_W-1:0]
  };

  assign direct_valid = w_valid && !w.paced && (beat0_pending || beat1_pending);
  assign direct_beat.data = beat0_pending ? w.beat0 : w.beat1;
  assign direct_beat.last = beat1_pending ? !beat0_pending : !w.two_beats;
  assign direct_beat.user = w.user;
  assign paced_valid = w_valid && w.paced && beat0_pending;
  assign paced_beat.data = w.beat0;
  assign paced_beat.user = w.user;
  assign paced_beat.due = w.release_time;
  assign paced_beat.conn = w_conn;
  assign paced_beat.gen = w_gen;
  assign paced_beat.interval = w.interval;

  // Return unused reservations with the release
  assign settle_valid = finish_fire;
  assign settle_direct  = w_ack ? 2'd2 - 2'(w.send) - 2'(w.send && w.two_beats) :
                                  2'(!(w.send && !w.paced));
  assign settle_release = !w_ack && !(w.send && w.paced);
  assign settle_arm = !w_ack && !w.arm;

  // Name the connection of a held header, whose next pacing time the rate table stores
  assign enter_valid = build_take && !req.ack && d.send && d.paced;
  assign enter_conn = req.conn;

  // Mark a connection that waits too far ahead for the calendar
  assign far_valid = build_take && !req.ack && far_wait;
  assign far_conn = req.conn;

  // Release and finish
  assign finish_valid = committed;
  assign finish_ack = w_ack;
  assign finish_tag = w_tag;
  assign finish_outcome = w.outcome;
  assign finish_due = w.due;
  assign finish_gen = w_gen;

  assign rel_valid = finish_fire;
  assign rel_conn = w_conn;
  assign rel_mask = w.mask;

  always_comb begin
    rel_ctx     = '0;
    rel_ctx.snd = w.snd;
    rel_ctx.txn = w.txn;
    rel_ctx.rcv = w.rcv;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt <= '0;
    else cnt <= build_take ? d.cnt : '0;
  end

  // Report the first send of each resync
  logic resync_first;

  assign resync_first = !req.ack && d.send && d.entry.dyn.resync && (plan.data_path == DATA_RETX ?
      !build_desc.dyn.resync_sent : plan.data_path == DATA_QUEUES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) errq_valid <= 1'b0;
    else errq_valid <= build_take && resync_first;
  end

  always_ff @(posedge clk) begin
    if (build_take) begin
      errq.code  <= EQ_RESYNC_SENT;
      errq.conn  <= req.conn;
      errq.psn   <= d.entry.st.psn;
      errq.rsn   <= d.entry.st.rsn;
      errq.stamp <= now_low;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) build_take |-> build_valid);

  a_alloc_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      desc_alloc_ready |-> desc_alloc_valid);

  a_release_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid |-> !itt_left && !ttt_left && !entry_left && !link_left && !beat_left);

  a_data_mask_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid |-> (rel_mask & ~((seg_mask_t'(1) << SEG_SND) | (seg_mask_t'(1) << SEG_TXN) |
                                  (seg_mask_t'(1) << SEG_RCV))) == '0);

  a_resend_of_waiting_push :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      build_take && !req.ack && d.send && plan.data_path inside {DATA_RETX, DATA_PROBE} &&
      build_desc.st.ptype == PT_PUSH && !build_desc.dyn.resync |-> waiting && !ending);

  a_paced_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_valid && w.paced |-> !w.two_beats);

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      desc_write_valid && !desc_write_accept |=> desc_write_valid && $stable(
      desc_write_idx
  ));
`endif

endmodule
