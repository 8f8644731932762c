// Transmit event choice

module isz_tx_decide #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    localparam int TAG_W = isz_tx_pkg::EVENT_W,
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_done,
    // The plan works on the low 32 bits of now and reads only the request reserve of params
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::time_t                               now,
    input  isz_pkg::params_t                             params,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     [isz_pkg::POOL_W:0] desc_level,
    input  logic                                         event_valid,
    output logic                                         event_ready,
    input  isz_pkg::conn_t                               event_conn,
    input  logic                                         event_ack,
    input  logic                     [        TAG_W-1:0] event_tag,
    input  logic                                         can_reserve_ack,
    input  logic                                         can_reserve_data,
    output logic                                         reserve_valid,
    output logic                                         reserve_ack,
    output logic                                         acq_valid,
    input  logic                                         acq_ready,
    output isz_pkg::conn_t                               acq_conn,
    input  logic                     [       SLOT_W-1:0] acq_slot,
    input  logic                                         gnt_valid,
    input  isz_pkg::conn_t                               gnt_conn,
    input  logic                     [       SLOT_W-1:0] gnt_slot,
    input  isz_pkg::ctx_t                                gnt_ctx,
    output logic                                         rate_read_valid,
    output isz_pkg::conn_t                               rate_read_conn,
    input  isz_tx_pkg::rate_t                            rate_read,
    input  isz_tx_pkg::pace_next_t                       pace_read,
    output isz_pkg::conn_t                               hold_conn,
    output isz_pkg::gen_t                                hold_gen,
    input  logic                                         hold_found,
    input  logic                                         res_valid,
    input  isz_tx_pkg::rate_result_t                     res,
    output logic                                         mark_valid,
    output isz_pkg::conn_t                               mark_conn,
    output logic                                         itt_read_valid,
    input  logic                                         itt_read_accept,
    output isz_pkg::pidx_t                               itt_read_idx,
    input  logic                                         itt_rsp_valid,
    input  isz_pkg::itt_t                                itt_rsp_rdata,
    output logic                                         ttt_read_valid,
    input  logic                                         ttt_read_accept,
    output isz_pkg::pidx_t                               ttt_read_idx,
    input  logic                                         ttt_rsp_valid,
    input  isz_pkg::ttt_t                                ttt_rsp_rdata,
    output logic                                         desc_read_valid,
    input  logic                                         desc_read_accept,
    output isz_pkg::pidx_t                               desc_read_idx,
    input  logic                                         desc_rsp_valid,
    input  isz_pkg::desc_t                               desc_rsp_rdata,
    output logic                                         build_valid,
    input  logic                                         build_take,
    output isz_tx_pkg::build_req_t                       build_req,
    output isz_pkg::itt_t                                build_rnr,
    output isz_pkg::itt_t                                build_candidate,
    output isz_pkg::ttt_t                                build_ttt,
    output isz_pkg::desc_t                               build_desc,
    output isz_tx_pkg::pace_next_t                       build_pace
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam int PTR_W = TAG_W + 1;
  localparam psn_t DATA_LIMIT = psn_t'(CFG.data_window);
  localparam psn_t REQUEST_LIMIT = psn_t'(CFG.req_window);
  localparam int CWND_FRAC_W = isz_rue_pkg::CWND_FRAC_W;
  localparam int CWND_INT_W = CWND_W - CWND_FRAC_W;

  // Leave a connection out of the calendar while its pacing time is further ahead than this. Far
  // connections are woken every half horizon, so each one reaches the calendar in time.
  localparam int FAR_NS = CFG.cal_slots * CFG.cal_slot_ns * 3 / 4;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [TAG_W-1:0] index_t;

  // Pool indices of the reads of one event
  typedef struct packed {
    pidx_t desc;
    pidx_t ttt;
    pidx_t rnr;
    pidx_t candidate;
  } read_idx_t;

  function automatic logic [7:0] popcount(logic [DATA_WIN-1:0] bits);
    logic [7:0] count;
    count = '0;
    for (int i = 0; i < DATA_WIN; i++) count = count + 8'(bits[i]);
    return count;
  endfunction

  // Keep the segments the event may use, with the window arithmetic done early. Of the peer
  // segment of view only the bases, the received bitmap and the retry receipt are read, and the
  // congestion segment is read at the grant.
  // verilator lint_off UNUSEDSIGNAL
  function automatic event_ctx_t take_ctx(ctx_t view);
    // verilator lint_on UNUSEDSIGNAL
    event_ctx_t taken;
    taken.ctl           = view.ctl;
    taken.snd           = view.snd;
    taken.txn           = view.txn;
    taken.rcv           = view.rcv;
    taken.rwin          = view.rwin;
    taken.peer_ack_base = view.peer.ack_base;
    taken.peer_receipt  = '{valid: view.peer.retry_valid, psn: view.peer.retry_psn,
                            attempt: view.peer.retry_attempt};
    taken.data_used     = view.snd.next_psn - view.peer.ack_base;
    taken.request_used  = view.snd.next_req_psn - view.peer.req_base;
    taken.unreported    = view.snd.next_psn - view.peer.rcv_base;
    taken.reported      = popcount(view.peer.rcv_bitmap);
    return taken;
  endfunction

  // Entry fields the build stage reads, buffered in place of whole entries
  typedef struct packed {
    conn_t    conn;
    rsn_t     rsn;
    len_t     length;
    handle_t  handle;
    itt_dyn_t dyn;
    pidx_t    q_next;
  } itt_view_t;

  typedef struct packed {
    rsn_t     rsn;
    psn_t     psn;
    pidx_t    itt_idx;
    attempt_t attempt;
    ttt_dyn_t dyn;
    pidx_t    nack_next;
    pidx_t    work_next;
  } ttt_view_t;

  // Take the buffered fields, which leaves the rest of entry unread
  // verilator lint_off UNUSEDSIGNAL
  function automatic itt_view_t itt_view(itt_t entry);
    return '{
        conn: entry.st.conn,
        rsn: entry.st.rsn,
        length: entry.st.length,
        handle: entry.st.handle,
        dyn: entry.dyn,
        q_next: entry.q_next
    };
  endfunction

  function automatic ttt_view_t ttt_view(ttt_t entry);
    return '{
        rsn: entry.st.rsn,
        psn: entry.st.psn,
        itt_idx: entry.st.itt_idx,
        attempt: entry.st.attempt,
        dyn: entry.dyn,
        nack_next: entry.nack_next,
        work_next: entry.work_next
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic itt_t itt_entry(itt_view_t view);
    itt_t entry;
    entry           = '0;
    entry.st.conn   = view.conn;
    entry.st.rsn    = view.rsn;
    entry.st.length = view.length;
    entry.st.handle = view.handle;
    entry.dyn       = view.dyn;
    entry.q_next    = view.q_next;
    return entry;
  endfunction

  function automatic ttt_t ttt_entry(ttt_view_t view);
    ttt_t entry;
    entry            = '0;
    entry.st.rsn     = view.rsn;
    entry.st.psn     = view.psn;
    entry.st.itt_idx = view.itt_idx;
    entry.st.attempt = view.attempt;
    entry.dyn        = view.dyn;
    entry.nack_next  = view.nack_next;
    entry.work_next  = view.work_next;
    return entry;
  endfunction

  // Event slots. Acquires leave in event order, but the store lets a grant pass an older
  // acquire of another connection, so the plan, read and build stages take the events in grant
  // order. The granted context waits in a RAM for the build stage, and the plan and read stages
  // keep only their fields.
  logic       [EVENTS-1:0] slot_busy;
  logic       [EVENTS-1:0] slot_ack;
  index_t                  slot_tag    [EVENTS];
  conn_t                   slot_conn   [EVENTS];
  plan_t                   slot_plan   [EVENTS];
  read_idx_t               slot_read   [EVENTS];
  index_t                  grant_order [EVENTS];
  index_t                  lock_event  [MAX_HELD];

  ptr_t                    alloc_ptr;
  index_t                  loading_index;
  ptr_t                    grant_ptr;
  ptr_t                    plan_ptr;
  ptr_t                    read_ptr;
  ptr_t                    build_ptr;

  index_t                  alloc_index;
  index_t                  grant_index;
  index_t                  plan_index;
  index_t                  read_index;
  index_t                  build_index;

  // Take the lowest free slot
  always_comb begin
    alloc_index = '0;
    for (int k = EVENTS - 1; k >= 0; k--) if (!slot_busy[k]) alloc_index = index_t'(k);
  end

  assign grant_index = lock_event[gnt_slot];
  assign plan_index  = loading_index;
  assign read_index  = grant_order[read_ptr[TAG_W-1:0]];
  assign build_index = grant_order[build_ptr[TAG_W-1:0]];

  // Acquire with the output slots reserved
  logic acq_fire;
  logic event_fire;
  logic slot_free;
  logic reserve_ok;

  assign slot_free     = ptr_t'(alloc_ptr - build_ptr) < ptr_t'(EVENTS);
  assign reserve_ok    = event_ack ? can_reserve_ack : can_reserve_data;
  assign acq_fire      = acq_valid && acq_ready;
  assign event_ready   = init_done && slot_free && (!acq_valid || acq_ready) && reserve_ok;
  assign event_fire    = event_valid && event_ready;
  assign reserve_valid = event_fire;
  assign reserve_ack   = event_ack;

  index_t acq_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid <= 1'b0;
      acq_conn  <= '0;
      acq_index <= '0;
    end else if (event_fire) begin
      acq_valid <= 1'b1;
      acq_conn  <= event_conn;
      acq_index <= alloc_index;
    end else if (acq_fire) begin
      acq_valid <= 1'b0;
    end
  end

  // Name the event of each lock slot, so a grant finds its event by the slot it carries
  always_ff @(posedge clk) begin
    if (acq_fire) lock_event[acq_slot] <= acq_index;
    if (gnt_valid) grant_order[grant_ptr[TAG_W-1:0]] <= grant_index;
  end

  // Take the grant and read the rate table
  logic       loading;
  rate_t      fresh_rate;
  event_ctx_t taken_ctx;

  assign rate_read_valid = gnt_valid;
  assign rate_read_conn  = gnt_conn;
  assign hold_conn       = gnt_conn;
  assign hold_gen        = gnt_ctx.ctl.gen;
  assign fresh_rate      = res_valid && res.conn == slot_conn[loading_index] ? res.rate : rate_read;
  assign taken_ctx       = take_ctx(gnt_ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading       <= 1'b0;
      loading_index <= '0;
    end else begin
      loading       <= gnt_valid;
      loading_index <= grant_index;
    end
  end

  always_ff @(posedge clk) begin
    if (event_fire) begin
      slot_ack[alloc_index]  <= event_ack;
      slot_tag[alloc_index]  <= event_tag;
      slot_conn[alloc_index] <= event_conn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      grant_ptr <= '0;
      slot_busy <= '0;
    end else begin
      if (event_fire) alloc_ptr <= alloc_ptr + 1'b1;
      if (gnt_valid) grant_ptr <= grant_ptr + 1'b1;
      if (build_take) slot_busy[build_index] <= 1'b0;
      if (event_fire) slot_busy[alloc_index] <= 1'b1;
    end
  end

  // Hold the context for the build stage, read one event ahead
  index_t     build_index_next;
  event_ctx_t build_ctx;

  assign build_index_next = build_take ? grant_order[index_t'(build_ptr[TAG_W-1:0] + 1'b1)] :
                                          build_index;

  isz_ram_1r1w #(
      .DEPTH         (EVENTS),
      .WIDTH         ($bits(event_ctx_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ctx_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(build_index_next),
      .rdata(build_ctx),
      .we   (gnt_valid),
      .waddr(grant_index),
      .wdata(taken_ctx)
  );

  // Plan the event from its context and rate entry
  // The plan is made in the cycle after the grant, so it never waits and
  // reads the rate table output directly.
  logic       plan_ready;
  logic       plan_ack;
  // The plan stage reads only the flags and list heads of plan_ctx
  // verilator lint_off UNUSEDSIGNAL
  event_ctx_t plan_ctx;
  // verilator lint_on UNUSEDSIGNAL
  rate_t      plan_rate;
  pace_next_t plan_pace;
  plan_t      plan;
  t1_t        now_low;

  // Keep the window written at set-up for a connection without a rate result. Only the two
  // windows of gnt_cc are read.
  // verilator lint_off UNUSEDSIGNAL
  isz_rue_pkg::cc_state_t gnt_cc;
  // verilator lint_on UNUSEDSIGNAL
  cwnd_t                  plan_setup_cwnd;
  logic                   plan_behind;

  assign gnt_cc = isz_rue_pkg::cc_state_t'(gnt_ctx.cc.state);

  // The connection's previous data header may still wait in the release buffer. The lock keeps
  // a new one from entering until this event is built, so the look at the grant holds.
  always_ff @(posedge clk) begin
    if (gnt_valid) begin
      plan_behind     <= hold_found;
      plan_ctx        <= taken_ctx;
      plan_setup_cwnd <= gnt_cc.fabric_cwnd < gnt_cc.endpoint_cwnd ? gnt_cc.fabric_cwnd :
                                                                      gnt_cc.endpoint_cwnd;
    end
  end

  assign now_low = now[T1_W-1:0];
  assign plan_ready = loading;
  assign plan_ack = slot_ack[plan_index];
  assign plan_rate = fresh_rate;
  assign plan_pace = pace_read;

  logic                  active;
  logic                  rate_current;
  logic                  pace_current;
  t1_t                   pace_ahead;
  cwnd_t                 cwnd;
  logic [  CWND_INT_W:0] cwnd_packets;
  logic [  CWND_INT_W:0] cwnd_limit;
  logic [     PSN_W+1:0] cwnd_room;
  logic                  data_open;
  logic                  request_open;
  logic                  cwnd_open;
  logic                  reserve_open;
  logic                  pull_data_ok;
  logic                  pull_req_ok;
  logic                  push_ok;
  logic                  data_waiting;
  logic                  retx_ok;
  logic                  probe_ok;
  logic                  sendable;
  logic                  pace_hold;

  assign active = plan_ctx.ctl.state == CONN_ACTIVE;
  assign rate_current = plan_rate.valid && plan_rate.gen == plan_ctx.ctl.gen;

  // A pacing time left by an earlier generation or long past counts as now
  assign pace_ahead = plan_pace.due - now_low;
  assign pace_current = plan_pace.gen == plan_ctx.ctl.gen && pace_ahead != '0 &&
                        pace_ahead[T1_W-1:PACE_AHEAD_W] == '0;

  // Until a result arrives the window written at set-up holds the connection
  // and it is not paced. A part packet of window allows a whole packet.
  assign cwnd = rate_current ? plan_rate.cwnd : plan_setup_cwnd;
  assign cwnd_packets = (CWND_INT_W + 1)'(cwnd[CWND_W-1:CWND_FRAC_W]) +
                        (CWND_INT_W + 1)'(cwnd[CWND_FRAC_W-1:0] != '0);
  assign cwnd_limit = cwnd_packets == '0 ? (CWND_INT_W + 1)'(1) : cwnd_packets;
  assign cwnd_room    = (PSN_W + 2)'(plan_ctx.unreported) - (PSN_W + 2)'(plan_ctx.reported) -
                        (PSN_W + 2)'(cwnd_limit);
  assign cwnd_open = (rate_current && plan_rate.paced) || cwnd_room[PSN_W+1];

  assign data_open = plan_ctx.data_used < DATA_LIMIT;
  assign request_open = plan_ctx.request_used < REQUEST_LIMIT;
  assign reserve_open = desc_level > params.desc_req_reserve;
  assign data_waiting = plan_ctx.txn.pull_data_q.valid || plan_ctx.txn.push_q.valid;
  assign pull_data_ok = plan_ctx.txn.pull_data_q.valid && data_open && cwnd_open;
  assign pull_req_ok = plan_ctx.txn.pull_q.valid && request_open && reserve_open;
  assign push_ok = plan_ctx.txn.push_q.valid && data_open && cwnd_open;
  // Resend and probe nothing after an ending NACK while a receipt waits for its walk, because the
  // walk of the NACK's own receipt frees the copies of its push. The walk that lifts the hold
  // wakes the connection.
  assign retx_ok = plan_ctx.snd.retx.valid && !plan_ctx.snd.ended_hold;
  assign probe_ok = plan_ctx.snd.probe_pending && plan_ctx.snd.send_order.valid &&
      !plan_ctx.snd.ended_hold;
  assign sendable = retx_ok || probe_ok || pull_data_ok || plan_ctx.txn.rnr_q.valid ||
                    pull_req_ok || push_ok;

  // Hold data until the pacing time, also after a result that cleared paced
  assign pace_hold = pace_current && pace_ahead > t1_t'(PACE_LEAD_NS);

  always_comb begin
    plan              = '0;
    plan.ack_path     = ACK_NONE;
    plan.data_path    = DATA_NONE;
    plan.candidate    = CAND_NONE;
    plan.paced        = rate_current && plan_rate.paced;
    // A send behind a header in the release buffer goes there too, so it cannot pass that header
    plan.held         = plan.paced || pace_current || plan_behind;
    plan.release_time = pace_current ? plan_pace.due : now_low;
    plan.interval     = plan.paced ? plan_rate.interval : '0;
    plan.distant      = pace_hold ? pace_ahead > t1_t'(FAR_NS) : plan.interval > pace_t'(FAR_NS);

    if (plan_ack) begin
      // ACK class: owed NACKs, the NACK list, the ACK, then the query
      if (!active) plan.ack_path = ACK_NONE;
      else if (plan_ctx.rcv.oow_owed) plan.ack_path = ACK_NACK_OOW;
      else if (plan_ctx.rcv.order_wait_owed) plan.ack_path = ACK_NACK_ORDER;
      else if (plan_ctx.rcv.none_pending_owed) plan.ack_path = ACK_NACK_NONE;
      else if (plan_ctx.rcv.nack_cursor_valid) plan.ack_path = ACK_NACK_CURSOR;
      else if (plan_ctx.rcv.head_nack_owed)
        plan.ack_path = plan_ctx.rcv.nack.valid ? ACK_NACK_HEAD : ACK_NACK_NONE;
      else if (plan_ctx.rcv.ack_owed || plan_ctx.rcv.unacked != '0) plan.ack_path = ACK_BITMAP;
      else if (plan_ctx.snd.query_pending) plan.ack_path = ACK_QUERY;
    end else if (active) begin
      plan.window_blocked = (data_waiting && !data_open) ||
                            (plan_ctx.txn.pull_q.valid && !request_open);
      plan.cwnd_blocked = data_waiting && data_open && !cwnd_open;
      plan.reserve_blocked = plan_ctx.txn.pull_q.valid && request_open && !reserve_open;

      // Data class: retransmit, pull data, then the send queues
      if (sendable && pace_hold) begin
        plan.data_path = DATA_PACED;
      end else if (retx_ok) begin
        plan.data_path = DATA_RETX;
      end else if (probe_ok) begin
        plan.data_path = DATA_PROBE;
      end else if (pull_data_ok) begin
        plan.data_path = DATA_PULL_DATA;
      end else if (plan_ctx.txn.rnr_q.valid || pull_req_ok || push_ok) begin
        plan.data_path = DATA_QUEUES;
        plan.rnr_read  = plan_ctx.txn.rnr_q.valid;
        plan.candidate = pull_req_ok ? CAND_PULL_REQ : push_ok ? CAND_PUSH : CAND_NONE;
      end
    end
  end

  assign mark_valid = plan_ready && !plan_ack && plan.cwnd_blocked && plan.data_path != DATA_PACED;
  assign mark_conn  = slot_conn[plan_index];

  // Keep the plan and the pool indices of its reads
  read_idx_t plan_read;

  assign plan_read.desc      = plan_ctx.snd.retx.valid ? plan_ctx.snd.retx.head :
                                                         plan_ctx.snd.send_order.tail;
  assign plan_read.ttt       = !plan_ack ? plan_ctx.txn.pull_data_q.head :
                               plan_ctx.rcv.nack_cursor_valid ? plan_ctx.rcv.nack_cursor :
                                                                plan_ctx.rcv.nack.head;
  assign plan_read.rnr       = plan_ctx.txn.rnr_q.head;
  assign plan_read.candidate = plan.candidate == CAND_PULL_REQ ? plan_ctx.txn.pull_q.head :
                                                                 plan_ctx.txn.push_q.head;

  always_ff @(posedge clk) begin
    if (plan_ready) begin
      slot_plan[plan_index] <= plan;
      slot_read[plan_index] <= plan_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_ptr <= '0;
    else if (plan_ready) plan_ptr <= plan_ptr + 1'b1;
  end

  // Issue pool reads. The send queue head is read along with the RNR queue
  // head, because only the entry tells whether the RNR head is due. A resent
  // copy's transaction entry is read once its descriptor has arrived, into the
  // candidate buffer, because only the entry tells whether the copy's push
  // still waits for that attempt.
  typedef struct packed {
    logic desc;
    logic ttt;
    logic rnr;
    logic candidate;
    logic copy;
  } reads_t;

  // Only the paths, the RNR flag and the candidate of p decide the reads
  // verilator lint_off UNUSEDSIGNAL
  function automatic reads_t reads_of(logic ack, plan_t p);
    reads_t reads;
    reads.desc      = !ack && (p.data_path == DATA_RETX || p.data_path == DATA_PROBE);
    reads.ttt       = ack ? p.ack_path inside {ACK_NACK_CURSOR, ACK_NACK_HEAD} :
                            p.data_path == DATA_PULL_DATA;
    reads.rnr       = !ack && p.data_path == DATA_QUEUES && p.rnr_read;
    reads.candidate = !ack && p.data_path == DATA_QUEUES && p.candidate != CAND_NONE;
    reads.copy      = reads.desc;
    return reads;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic       read_ready;
  read_idx_t  read_idx;
  plan_t      read_plan;
  reads_t     read_need;
  reads_t     read_done;
  reads_t     read_done_next;
  logic       read_rnr_now;
  logic       rnr_credit;
  logic       candidate_credit;
  logic       ttt_credit;
  logic       desc_credit;
  logic       rnr_issue;
  logic       candidate_issue;
  logic       read_finished;
  logic [1:0] copy_desc_due;
  logic       copy_known;
  pidx_t      copy_idx;
  pidx_t      copy_arrived;
  pidx_t      copy_read_idx;
  logic       read_copy_now;

  assign read_ready = read_ptr != plan_ptr;
  assign read_idx = slot_read[read_index];
  assign read_plan = slot_plan[read_index];
  assign read_need = reads_of(slot_ack[read_index], read_plan);
  assign read_rnr_now = read_need.rnr && !read_done.rnr;

  assign desc_read_valid = read_ready && read_need.desc && !read_done.desc && desc_credit;
  assign desc_read_idx = read_idx.desc;
  assign ttt_read_valid = read_ready && read_need.ttt && !read_done.ttt && ttt_credit;
  assign ttt_read_idx    = read_idx.ttt;
  assign read_copy_now = read_need.copy && !read_done.copy && (copy_known || copy_desc_due[1]);
  assign itt_read_valid  = read_ready && (read_rnr_now ? rnr_credit :
      ((read_need.candidate && !read_done.candidate) || read_copy_now) && candidate_credit);
  assign itt_read_idx    = read_rnr_now ? read_idx.rnr : read_need.copy ? copy_read_idx :
                                                                          read_idx.candidate;
  assign rnr_issue = itt_read_accept && read_rnr_now;
  assign candidate_issue = itt_read_accept && !read_rnr_now;

  always_comb begin
    read_done_next           = read_done;
    read_done_next.desc      = read_done.desc || desc_read_accept;
    read_done_next.ttt       = read_done.ttt || ttt_read_accept;
    read_done_next.rnr       = read_done.rnr || rnr_issue;
    read_done_next.candidate = read_done.candidate || candidate_issue;
    read_done_next.copy      = read_done.copy || candidate_issue;
  end

  assign read_finished = read_ready && (read_done_next | ~read_need) == '1;

  // Take the transaction index of a resent copy as its descriptor arrives, two cycles after the
  // read, and read the entry in that cycle when the port is free. An index beyond the pool, which
  // only pull data carries, reads entry zero instead.
  assign copy_arrived = 32'(desc_rsp_rdata.st.itt_idx) < pool_entries(CFG) ?
      desc_rsp_rdata.st.itt_idx : '0;
  assign copy_read_idx = copy_desc_due[1] ? copy_arrived : copy_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_desc_due <= '0;
      copy_known    <= 1'b0;
    end else begin
      copy_desc_due <= {copy_desc_due[0], desc_read_accept && read_need.copy};
      if (read_finished) copy_known <= 1'b0;
      else if (copy_desc_due[1]) copy_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_desc_due[1]) copy_idx <= copy_arrived;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      read_done <= '0;
    end else if (read_finished) begin
      read_ptr  <= read_ptr + 1'b1;
      read_done <= '0;
    end else begin
      read_done <= read_done_next;
    end
  end

  // Route ITT responses by the order of their reads
  logic [1:0] itt_is_rnr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) itt_is_rnr <= '0;
    else itt_is_rnr <= {itt_is_rnr[0], rnr_issue};
  end

  itt_view_t rnr_view;
  itt_view_t candidate_view;
  ttt_view_t ttt_view_out;

  assign build_rnr       = itt_entry(rnr_view);
  assign build_candidate = itt_entry(candidate_view);
  assign build_ttt       = ttt_entry(ttt_view_out);

  logic   build_ready;
  logic   rnr_valid;
  logic   candidate_valid;
  logic   ttt_valid;
  logic   desc_valid;
  reads_t build_need;

  isz_tx_response #(
      .T    (itt_view_t),
      .DEPTH(2)
  ) u_rnr_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (rnr_issue),
      .credit (rnr_credit),
      .s_valid(itt_rsp_valid && itt_is_rnr[1]),
      .s_data (itt_view(itt_rsp_rdata)),
      .m_valid(rnr_valid),
      .m_ready(build_take && build_need.rnr),
      .m_data (rnr_view)
  );

  isz_tx_response #(
      .T    (itt_view_t),
      .DEPTH(2)
  ) u_candidate_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (candidate_issue),
      .credit (candidate_credit),
      .s_valid(itt_rsp_valid && !itt_is_rnr[1]),
      .s_data (itt_view(itt_rsp_rdata)),
      .m_valid(candidate_valid),
      .m_ready(build_take && (build_need.candidate || build_need.copy)),
      .m_data (candidate_view)
  );

  isz_tx_response #(
      .T    (ttt_view_t),
      .DEPTH(2)
  ) u_ttt_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (ttt_read_accept),
      .credit (ttt_credit),
      .s_valid(ttt_rsp_valid),
      .s_data (ttt_view(ttt_rsp_rdata)),
      .m_valid(ttt_valid),
      .m_ready(build_take && build_need.ttt),
      .m_data (ttt_view_out)
  );

  isz_tx_response #(
      .T    (desc_t),
      .DEPTH(2)
  ) u_desc_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (desc_read_accept),
      .credit (desc_credit),
      .s_valid(desc_rsp_valid),
      .s_data (desc_rsp_rdata),
      .m_valid(desc_valid),
      .m_ready(build_take && build_need.desc),
      .m_data (build_desc)
  );

  // Hand the event over once its responses are in
  assign build_ready = build_ptr != read_ptr;
  assign build_need = reads_of(slot_ack[build_index], slot_plan[build_index]);
  assign build_valid = build_ready && (!build_need.rnr || rnr_valid) &&
                       (!(build_need.candidate || build_need.copy) || candidate_valid) &&
                       (!build_need.ttt || ttt_valid) && (!build_need.desc || desc_valid);

  assign build_req.ack = slot_ack[build_index];
  assign build_req.tag = slot_tag[build_index];
  assign build_req.conn = slot_conn[build_index];
  assign build_req.ctx = build_ctx;
  assign build_req.plan = slot_plan[build_index];

  // Next pacing time of a held send, early when its header leaves late. The departure of the
  // last header of the connection writes the exact time.
  assign build_pace.gen = build_ctx.ctl.gen;
  assign build_pace.due = slot_plan[build_index].release_time +
                          t1_t'(slot_plan[build_index].interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) build_ptr <= '0;
    else if (build_take) build_ptr <= build_ptr + 1'b1;
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> grant_ptr != alloc_ptr);

  a_plan_in_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      loading |-> grant_order[plan_ptr[TAG_W-1:0]] == loading_index);

  a_grant_of_waiting_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> gnt_conn == slot_conn[grant_index] && slot_busy[grant_index]);

  a_alloc_of_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_fire |-> !slot_busy[alloc_index]);

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) build_take |-> build_valid);

  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptr_t'(alloc_ptr - build_ptr) <= ptr_t'(EVENTS));

  a_acquire_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_conn
  ));

  a_one_itt_read_per_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(rnr_issue && candidate_issue));

  a_copy_descriptor_arrives :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      copy_desc_due[1] |-> desc_rsp_valid);

  a_itt_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itt_rsp_valid |-> $past(itt_read_accept, 2));
`endif

endmodule
