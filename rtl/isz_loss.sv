// Loss recovery

module isz_loss #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              init_done,
    input  isz_pkg::time_t                                    now,
    // Only the loss fields of params are read
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::params_t                                  params,
    // verilator lint_on UNUSEDSIGNAL
    // ACK follow-ups
    input  logic                                              fu_valid,
    output logic                                              fu_ready,
    input  isz_pkg::conn_t                                    fu_conn,
    input  isz_loss_pkg::fu_note_t                            fu_note,
    // Retransmit timer fires
    input  logic                                              fire_valid,
    output logic                                              fire_ready,
    input  isz_pkg::conn_t                                    fire_conn,
    // Timer requests
    input  isz_pkg::order_t                                   order,
    output logic                                              arm_valid,
    input  logic                                              arm_ready,
    output isz_pkg::arm_t                                     arm,
    // Context port
    output logic                                              acq_valid,
    input  logic                                              acq_ready,
    output isz_pkg::conn_t                                    acq_conn,
    input  logic                                              gnt_valid,
    input  isz_pkg::conn_t                                    gnt_conn,
    input  isz_loss_pkg::timer_view_t                         gnt_ctx,
    output logic                                              rel_valid,
    output isz_pkg::conn_t                                    rel_conn,
    output isz_pkg::seg_mask_t                                rel_mask,
    output isz_loss_pkg::timer_view_t                         rel_ctx,
    // Descriptor pool
    output logic                                              desc_req_valid,
    input  logic                                              desc_req_ready,
    output logic                                              desc_req_write,
    output isz_pkg::pidx_t                                    desc_req_idx,
    output logic                   [isz_pkg::DESC_GROUPS-1:0] desc_req_mask,
    output isz_pkg::desc_t                                    desc_req_wdata,
    input  logic                                              desc_rsp_valid,
    input  isz_pkg::desc_t                                    desc_rsp_rdata,
    output logic                                              desc_free_valid,
    input  logic                                              desc_free_ready,
    output isz_pkg::pidx_t                                    desc_free_idx,
    // ITT pool
    output logic                                              itt_req_valid,
    input  logic                                              itt_req_ready,
    output logic                                              itt_req_write,
    output isz_pkg::pidx_t                                    itt_req_idx,
    output logic                   [ isz_pkg::ITT_GROUPS-1:0] itt_req_mask,
    output isz_pkg::itt_t                                     itt_req_wdata,
    input  logic                                              itt_rsp_valid,
    input  isz_pkg::itt_t                                     itt_rsp_rdata,
    // TTT pool
    output logic                                              ttt_req_valid,
    input  logic                                              ttt_req_ready,
    output logic                                              ttt_req_write,
    output isz_pkg::pidx_t                                    ttt_req_idx,
    output logic                   [ isz_pkg::TTT_GROUPS-1:0] ttt_req_mask,
    output isz_pkg::ttt_t                                     ttt_req_wdata,
    input  logic                                              ttt_rsp_valid,
    input  isz_pkg::ttt_t                                     ttt_rsp_rdata,
    output logic                                              ttt_free_valid,
    input  logic                                              ttt_free_ready,
    output isz_pkg::pidx_t                                    ttt_free_idx,
    // Completion walk
    output logic                                              cw_req_valid,
    input  logic                                              cw_req_ready,
    output isz_pkg::conn_t                                    cw_req_conn,
    output isz_loss_pkg::timer_view_t                         cw_req_ctx,
    input  logic                                              cw_rsp_valid,
    input  isz_pkg::ctx_txn_t                                 cw_rsp_txn,
    input  logic                                              cw_rsp_more,
    // Scheduler wakes
    output logic                                              wake_valid,
    input  logic                                              wake_ready,
    output isz_pkg::wake_t                                    wake,
    // Reclaim requests
    output logic                                              reclaim_valid,
    input  logic                                              reclaim_ready,
    output isz_pkg::conn_t                                    reclaim_conn,
    // Counters and error queue
    output isz_pkg::cnt_evt_t                                 cnt,
    output logic                                              errq_valid,
    output isz_pkg::errq_entry_t                              errq
);

  import isz_pkg::*;
  import isz_loss_pkg::*;

  localparam int POOL_DEPTH = pool_entries(CFG);
  localparam int MAX_STEPS = 8;
  localparam int OUT_DEPTH = 2;
  localparam int WAKE_DEPTH = 2 * OUT_DEPTH;
  localparam int FREE_DEPTH = 4;
  localparam logic [3:0] MAX_BACKOFF = 4'd6;
  localparam int LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int WAKE_LEVEL_W = $clog2(WAKE_DEPTH + 1);
  localparam logic [2:0] FINISH_LAST = 3'd5;

  // A resumed walk goes on from the scan cursor that its walk before it left. A sweep walk scans
  // past every kept descriptor to the tail.
  typedef struct packed {
    conn_t    conn;
    logic     fire;
    logic     resume;
    logic     sweep;
    fu_note_t note;
  } loss_evt_t;

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_NOTE    = 3'd1,
    S_WALK    = 3'd2,
    S_FINISH  = 3'd3,
    S_RELEASE = 3'd4,
    S_RETX    = 3'd5,
    S_TAIL    = 3'd6,
    S_SCAN    = 3'd7
  } state_e;

  typedef enum logic [1:0] {
    R_READ   = 2'd0,
    R_WAIT   = 2'd1,
    R_DECIDE = 2'd2,
    R_LINK   = 2'd3
  } retx_step_e;

  // Pool operations of one walk step
  typedef struct packed {
    logic desc_cur;
    logic desc_link;
    logic itt_read;
    logic itt_write;
    logic ttt_read;
    logic ttt_entry;
    logic ttt_prev;
    logic ttt_next;
    logic ttt_free;
  } todo_t;

  state_e state;
  t1_t    now_t1;

  assign now_t1 = now[T1_W-1:0];

  // Output FIFOs and their reservations
  loss_evt_t               requeue_in;
  loss_evt_t               requeue_out;
  logic                    requeue_valid;
  logic                    requeue_pop;
  logic                    requeue_push;
  logic                    requeue_push_ready;
  logic      [LEVEL_W-1:0] requeue_level;
  wake_t                   wake_in;
  logic                    wake_push;
  logic                    wake_push_ready;
  logic [WAKE_LEVEL_W-1:0] wake_level;
  arm_t                    arm_in;
  logic                    arm_push;
  logic                    arm_push_ready;
  logic      [LEVEL_W-1:0] arm_level;
  logic                    reclaim_push;
  logic                    reclaim_push_ready;
  logic      [LEVEL_W-1:0] reclaim_level;
  logic      [        1:0] in_flight;
  logic                    room;

  // Every event may push once to each FIFO, twice to the wake FIFO (a query and a resend). An
  // event taken from the re-queue frees its own place there, or two re-queued walks in flight
  // would lock the queue full.
  assign room = init_done && in_flight < 2'd2 &&
      3'(requeue_level) + 3'(in_flight) < 3'(OUT_DEPTH) + 3'(requeue_valid) &&
      4'(wake_level) + 4'({in_flight, 1'b0}) <= 4'(WAKE_DEPTH - 2) &&
      2'(arm_level) + in_flight < 2'(OUT_DEPTH) &&
      2'(reclaim_level) + in_flight < 2'(OUT_DEPTH);

  // Prefer re-queued walks, and alternate timer fires with follow-ups. A fire acts on the peer
  // state it finds, so it must not starve the follow-ups that bring newer state.
  logic        pend_valid;
  logic        pend_granted;
  logic        load;
  loss_evt_t   pend_evt;
  logic        grant_direct;
  logic        grant_parked;
  logic        view_parked;
  timer_view_t parked_view;
  timer_view_t load_view;
  loss_evt_t   next_evt;
  logic        acquire;
  logic        take_fire;
  logic        fire_last;

  assign take_fire = fire_valid && (!fu_valid || !fire_last);

  always_comb begin
    next_evt = '0;
    if (requeue_valid) begin
      next_evt = requeue_out;
    end else if (take_fire) begin
      next_evt.conn = fire_conn;
      next_evt.fire = 1'b1;
    end else begin
      next_evt.conn = fu_conn;
      next_evt.note = fu_note;
    end
  end

  assign acq_valid   = (requeue_valid || fire_valid || fu_valid) && !pend_valid && room;
  assign acq_conn    = next_evt.conn;
  assign acquire     = acq_valid && acq_ready;
  assign requeue_pop = acquire && requeue_valid;
  assign fire_ready  = acquire && !requeue_valid && take_fire;
  assign fu_ready    = acquire && !requeue_valid && !take_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fire_last <= 1'b0;
    else if (acquire && !requeue_valid) fire_last <= take_fire;
  end

  // A grant that finds the walk idle goes straight to the working view. One that arrives during
  // a walk is parked in a RAM and counts as granted a cycle later, once it can be read back.
  assign grant_direct = state == S_IDLE || state == S_RELEASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid   <= 1'b0;
      pend_granted <= 1'b0;
      grant_parked <= 1'b0;
      view_parked  <= 1'b0;
    end else begin
      if (acquire) pend_valid <= 1'b1;
      else if (load) pend_valid <= 1'b0;
      if ((gnt_valid && grant_direct) || grant_parked) pend_granted <= 1'b1;
      else if (load) pend_granted <= 1'b0;
      grant_parked <= gnt_valid && !grant_direct;
      if (gnt_valid) view_parked <= !grant_direct;
    end
  end

  assign load = (state == S_IDLE || state == S_RELEASE) && pend_granted;

  always_ff @(posedge clk) begin
    if (acquire) pend_evt <= next_evt;
  end

  isz_ram_1r1w #(
      .DEPTH         (1),
      .WIDTH         ($bits(timer_view_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_parked (
      .clk  (clk),
      .re   (1'b1),
      .raddr(1'b0),
      .rdata(parked_view),
      .we   (gnt_valid && !grant_direct),
      .waddr(1'b0),
      .wdata(gnt_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + 2'(acquire) - 2'(rel_valid);
  end

  // Walk state
  loss_evt_t        evt;
  timer_view_t      work;
  logic             active;
  logic      [ 3:0] steps;
  logic      [ 3:0] issued;
  logic             walk_first;
  logic             walk_end;
  logic             progress;
  logic             moved;
  logic             stopped;
  logic             limit_hit;
  logic             failed;
  logic             more;
  logic             want_wake;
  logic             want_query;
  logic      [24:0] rack_sum;
  logic      [24:0] rto_base;
  logic      [24:0] probe_base;
  logic             sampled;
  t1_t              sample_end;
  t1_t              rack_limit;
  t1_t              rto;
  t1_t              loss_wait;

  // Read-ahead of the next descriptor
  logic             fetch_pending;
  logic             head_read;
  pidx_t            fetch_idx;
  logic             read_out;
  pidx_t            read_idx;
  logic             read_discard;
  logic             read_want;
  logic             read_issue;
  pidx_t            issue_idx;
  logic             rsp_now;
  logic             rsp_keep;
  logic             rsp_has_next;

  // Current descriptor
  logic             cur_valid;
  pidx_t            cur_idx;
  desc_t            cur;
  desc_t            cur_new;
  pidx_t            link_idx;
  pidx_t            op_idx;
  logic             op_static;
  logic             cur_received;
  logic             cur_before_rack;
  logic             cur_expired;
  logic             cur_hold_over;
  t1_t              cur_age;
  logic             judge_received;
  logic             judge_before_rack;
  logic             judge_expired;
  logic             judge_hold_over;
  t1_t              judge_age;
  itt_t             itt_data;
  ttt_t             ttt_data;
  todo_t            todo;
  logic             itt_wait;
  logic             ttt_wait;

  // Finish
  logic      [ 2:0] finish_step;
  logic             cw_sent;
  logic             cw_done;
  t1_t              arm_t1;
  t1_t              arm_gap;
  t1_t              nack_t1;
  t1_t              nack_gap;
  t1_t              nack_age;
  logic             nack_due;
  logic             query_now;
  logic             arm_want;
  logic             arm_cancel;
  time_t            arm_deadline;
  t1_t              probe_ref;
  t1_t              probe_t1;
  t1_t              probe_gap;
  logic             probe_due;
  logic             probe_now;
  logic             tail_read;
  logic             tail_issued;
  logic             tail_done;
  logic             tail_received;
  t1_t              tail_t1;

  assign load_view = view_parked ? parked_view : work;

  isz_loss_judge u_judge (
      .desc        (desc_rsp_rdata),
      .peer        (work.peer),
      .receipt     (evt.note.receipt),
      .now_t1      (now_t1),
      .rack_valid  (sampled),
      .rack_t1     (work.snd.rack_t1),
      .rack_limit  (rack_limit),
      .received    (judge_received),
      .before_rack (judge_before_rack),
      .rack_expired(judge_expired),
      .hold_over   (judge_hold_over),
      .age         (judge_age)
  );

  // Decide on the head descriptor
  logic                             decide;
  logic                             free_room;
  logic  [$clog2(FREE_DEPTH+1)-1:0] free_level;
  logic                             rto_lost;
  logic                             rack_lost;
  logic                             hold_lost;
  logic                             lost;
  logic                             popped;
  logic  [              RETX_W-1:0] count_next;
  logic                             exceeded;
  logic                             own_itt;
  logic                             ops_done;
  logic                             trailing;
  t1_t                              hold_t1;

  // Find the copy refused for order through its ITT entry
  logic  [                     2:0] note_step;
  pidx_t                            note_desc_idx;
  desc_t                            note_entry;
  logic                             note_itt_found;
  logic                             note_desc_found;
  logic                             note_leave;

  // Free received descriptors from the retransmit list
  retx_step_e                       retx_step;
  pidx_t                            retx_idx;
  pidx_t                            retx_prev;
  pidx_t                            retx_next;
  logic                             retx_prev_valid;
  logic                             retx_received;
  logic                             retx_last;
  logic  [                     3:0] retx_count;
  logic                             retx_go;
  logic                             retx_free;
  logic                             retx_done;

  // Free received descriptors behind a kept one
  retx_step_e                       scan_step;
  pidx_t                            scan_idx;
  pidx_t                            scan_prev;
  pidx_t                            scan_next;
  logic                             scan_received;
  logic                             scan_onward;
  logic                             scan_last;
  logic                             scan_end;
  logic                             scan_done;
  logic                             scan_linking;
  logic                             scan_start;
  logic                             scan_go;
  logic                             scan_free;
  logic                             scan_link_now;
  logic                             scan_fetch;
  logic                             scan_read_ahead;
  logic                             scan_ahead;
  logic                             scan_anchor;
  logic                             scan_pull;
  logic                             scan_ran;
  logic                             scan_cut;
  pidx_t                            scan_ttt_idx;
  logic                             tail_sweep;
  logic                             sweep_due;

  // Newest PSN the peer reports received in each window, and one past it. Two stages, because
  // they are first used as the walk ends, no earlier than the fourth cycle after the load.
  localparam int DATA_HIGH_W = $clog2(DATA_WIN);
  localparam int REQ_HIGH_W = $clog2(REQ_WIN);

  logic [DATA_HIGH_W-1:0] data_high_next;
  logic [ REQ_HIGH_W-1:0] req_high_next;
  logic [DATA_HIGH_W-1:0] data_high;
  logic [ REQ_HIGH_W-1:0] req_high;
  logic                   data_any;
  logic                   req_any;
  psn_t                   data_top;
  psn_t                   req_top;

  always_comb begin
    data_high_next = '0;
    for (int i = 0; i < DATA_WIN; i++) begin
      if (work.peer.rcv_bitmap[i]) data_high_next = DATA_HIGH_W'(i);
    end
    req_high_next = '0;
    for (int i = 0; i < REQ_WIN; i++) begin
      if (work.peer.req_bitmap[i]) req_high_next = REQ_HIGH_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    data_high <= data_high_next;
    req_high  <= req_high_next;
    data_any  <= |work.peer.rcv_bitmap;
    req_any   <= |work.peer.req_bitmap;
    data_top  <= work.peer.rcv_base + (data_any ? psn_t'(data_high) + 1'b1 : '0);
    req_top   <= work.peer.req_base + (req_any ? psn_t'(req_high) + 1'b1 : '0);
  end

  // The peer reports a later PSN of the descriptor's window
  function automatic logic later_reported(psn_t psn, logic req_window);
    return req_window ? psn_lt(psn, req_top) : psn_lt(psn, data_top);
  endfunction

  // A tail is not the newest packet in flight once the scan has freed a newer one. That shows
  // as a send no later than the newest echo, or as a later PSN reported for a first copy,
  // because first copies leave in PSN order. RACK covers such a tail, so it takes no probe.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic tail_passed(desc_t entry);
    return (sampled && t1_before_eq(entry.dyn.send_t1, work.snd.rack_t1)) ||
        (entry.dyn.retx_count == '0 && !entry.dyn.retry && !entry.dyn.resync &&
         later_reported(entry.st.psn, entry.st.req_window));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign note_itt_found = itt_rsp_rdata.st.conn == evt.conn &&
      itt_rsp_rdata.st.rsn == evt.note.rsn && 32'(itt_rsp_rdata.dyn.desc_idx) < POOL_DEPTH &&
      (evt.note.code == code_t'(PT_RESYNC) || itt_rsp_rdata.dyn.attempt == evt.note.attempt);
  assign note_desc_found = desc_rsp_rdata.st.conn == evt.conn &&
      desc_rsp_rdata.st.psn == evt.note.psn && desc_rsp_rdata.st.req_window == evt.note.req_window;

  always_comb begin
    note_leave = 1'b0;
    case (note_step)
      3'd0: note_leave = 32'(evt.note.itt_idx) >= POOL_DEPTH;
      3'd1: note_leave = itt_rsp_valid && !note_itt_found;
      3'd3: note_leave = desc_rsp_valid && !note_desc_found;
      3'd4: note_leave = desc_req_ready;
      default: ;
    endcase
  end

  assign ops_done = todo == '0 && !itt_wait && !ttt_wait;

  // Count off a receipt as the last walk that carries it ends, and lift the hold of an ending NACK
  // once no receipt is left to walk. The count is never taken below zero, because a walk queued
  // before a teardown may end after the next set-up.
  logic finish_done;
  logic receipt_done;
  logic hold_lifted;

  assign finish_done = state == S_FINISH && cw_done && finish_step == FINISH_LAST &&
      !desc_free_valid;
  assign receipt_done = finish_done && !more && evt.note.receipt.valid &&
      work.snd.receipt_walks != '0;
  assign hold_lifted = receipt_done && work.snd.receipt_walks == 4'd1 && work.snd.ended_hold;

  // A received descriptor leaves once the free FIFO takes it
  assign retx_go   = state == S_RETX && retx_step == R_DECIDE && (!retx_received || free_room);
  assign retx_free = retx_go && retx_received;
  assign retx_done = retx_last || retx_count == 4'(MAX_STEPS);

  // Step past a kept descriptor while something behind it may have been reported. That holds
  // for one sent no later than the newest echo, and for one below the newest PSN reported in its
  // window, because first copies leave in PSN order and an ACK lost before it may have carried
  // that echo. It holds as well while the other window reports a PSN past a hole, because that
  // PSN may lie behind. A held copy carries its hold end. A NACK's receipt moves no echo, so a
  // walk that carries a receipt steps past every kept one, and so does a sweep walk.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic pass_kept(desc_t entry);
    return entry.dyn.order_hold || evt.note.receipt.valid || evt.sweep ||
        (sampled && t1_before_eq(entry.dyn.send_t1, work.snd.rack_t1)) ||
        later_reported(entry.st.psn, entry.st.req_window) ||
        (entry.st.req_window ? data_any : req_any);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign scan_start = stopped && cur_idx != work.snd.send_order.tail &&
      steps != 4'(MAX_STEPS) && pass_kept(cur);
  assign scan_go = state == S_SCAN && scan_step == R_DECIDE && ops_done &&
      (!scan_received || free_room);
  assign scan_free = scan_go && scan_received;
  assign scan_end = scan_last || (!scan_received && !scan_onward) ||
      steps == 4'(MAX_STEPS - 1);

  // Link the last kept descriptor past a run of freed ones once, when the run ends. A freed tail
  // needs no link, because the tail moves back. Otherwise read on in the decide cycle.
  assign scan_link_now = scan_go && (scan_received ? !scan_last && steps == 4'(MAX_STEPS - 1) :
      scan_linking);
  assign scan_fetch = scan_go && !scan_link_now && !scan_end && !scan_ahead;

  // Read the next descriptor as the response arrives, outside a run of freed ones. The decision
  // in the cycle after then never waits or links, so the response lands in R_WAIT. A scan that
  // ends there leaves the read to S_TAIL, which drops it.
  assign scan_read_ahead = state == S_SCAN && scan_step == R_WAIT && desc_rsp_valid &&
      !scan_linking && ops_done && free_room && scan_idx != work.snd.send_order.tail &&
      steps != 4'(MAX_STEPS - 1);
  assign decide = state == S_WALK && cur_valid && ops_done && !walk_end && free_room;

  // Sweep to a reported tail that a stopped scan did not reach. A tail reported by a base alone
  // (a pull request by req_base, or a retry by ack_base) lets pass_kept pass nothing ahead of it.
  // A sweep walk starts no further sweep, because a tail held as the cursor would re-queue it
  // forever.
  assign tail_sweep = state == S_TAIL && tail_read && desc_rsp_valid && !scan_ahead &&
      judge_received && stopped && !failed && !evt.sweep;
  // A copy refused for order is resent when its hold ends, and never found lost before
  assign hold_lost = !cur_received && cur.dyn.order_hold && cur_hold_over;
  assign rack_lost = !cur_received && !cur.dyn.order_hold && cur_before_rack && cur_expired;
  assign rto_lost = evt.fire && steps == '0 && !cur_received && !cur.dyn.order_hold && !rack_lost &&
      cur_age >= rto;
  assign lost = hold_lost || rack_lost || rto_lost;
  assign popped = cur_received || lost;
  assign count_next = &cur.dyn.retx_count ? cur.dyn.retx_count : cur.dyn.retx_count + 1'b1;
  assign exceeded = count_next > params.retx_limit;
  assign own_itt = cur.st.ptype == PT_PUSH || cur.st.ptype == PT_PULL_REQ;
  assign trailing = work.peer.ack_base != work.peer.rcv_base;

  // The peer's acknowledged base has trailed, without moving, for the lost-NACK timeout
  assign nack_due = nack_age >= t1_t'(params.lost_nack_timeout_ns);
  assign query_now = evt.fire && trailing && nack_due && !failed && !limit_hit;

  // A fire that finds nothing lost resends the tail as a probe, unless the peer has it
  assign probe_now = evt.fire && stopped && !moved && !failed && !tail_received &&
      !work.snd.probe_pending && probe_due;

  always_ff @(posedge clk) hold_t1 <= now_t1 + t1_t'(params.rto_min_ns);

  // Read the head as the event loads, when the walk goes straight to it
  assign head_read = load && load_view.ctl.state == CONN_ACTIVE && !pend_evt.note.valid &&
      !load_view.snd.retx.valid && load_view.snd.send_order.valid;

  // Read the next descriptor once the current one has a slot to land in. A read issued on the
  // cycle a response arrives needs the step before it finished, so the decision follows at once.
  assign rsp_now = desc_rsp_valid && read_out;
  assign rsp_keep = rsp_now && !read_discard;
  assign rsp_has_next = rsp_keep && read_idx != work.snd.send_order.tail;
  assign issue_idx = rsp_has_next ? desc_rsp_rdata.next : fetch_idx;
  assign read_want    = state == S_WALK && !walk_end && (rsp_has_next || fetch_pending) &&
      (!read_out || rsp_now) && issued != 4'(MAX_STEPS) && !todo.desc_cur && !todo.desc_link &&
      (rsp_keep ? ops_done : (!cur_valid || decide)) && !(decide && !popped);
  assign read_issue = read_want && desc_req_ready;

  // Pool port use
  logic desc_cur_go;
  logic desc_link_go;
  logic itt_read_go;
  logic itt_write_go;
  logic ttt_read_go;
  logic ttt_write_go;
  logic ttt_free_go;
  logic itt_found;
  logic ttt_found;
  logic itt_in_range;
  logic ttt_in_range;

  assign itt_in_range = 32'(cur.st.itt_idx) < POOL_DEPTH;
  assign ttt_in_range = 32'(cur.st.ttt_idx) < POOL_DEPTH;

  // The operations of a step use their own copy, because the next descriptor may land in cur
  assign itt_found = itt_rsp_rdata.st.conn == evt.conn && itt_rsp_rdata.st.rsn == cur_new.st.rsn &&
      !(itt_rsp_rdata.dyn.state inside {ITT_RESYNC_WAIT, ITT_COMPLETE, ITT_REPORTED,
                                        ITT_RESYNC_REPORTED});
  assign ttt_found = ttt_rsp_rdata.st.conn == evt.conn && ttt_rsp_rdata.dyn.state != TTT_FREE;

  always_comb begin
    desc_req_valid = read_want;
    desc_req_write = 1'b0;
    desc_req_idx   = issue_idx;
    desc_req_mask  = '0;
    desc_req_wdata = cur_new;
    if (todo.desc_cur) begin
      desc_req_valid               = 1'b1;
      desc_req_write               = 1'b1;
      desc_req_idx                 = op_idx;
      desc_req_mask[DESC_G_DYN]    = 1'b1;
      desc_req_mask[DESC_G_STATIC] = op_static;
    end else if (todo.desc_link) begin
      desc_req_valid             = 1'b1;
      desc_req_write             = 1'b1;
      desc_req_idx               = link_idx;
      desc_req_mask[DESC_G_NEXT] = 1'b1;
      desc_req_wdata.next        = op_idx;
    end
    if (head_read) begin
      desc_req_valid = 1'b1;
      desc_req_write = 1'b0;
      desc_req_idx   = load_view.snd.send_order.head;
    end
    if (state == S_NOTE) begin
      desc_req_valid            = note_step == 3'd2 || note_step == 3'd4;
      desc_req_write            = note_step == 3'd4;
      desc_req_idx              = note_desc_idx;
      desc_req_mask             = '0;
      desc_req_mask[DESC_G_DYN] = note_step == 3'd4;
      desc_req_wdata            = note_entry;
    end
    if (state == S_TAIL) begin
      desc_req_valid = tail_read && !tail_issued;
      desc_req_write = 1'b0;
      desc_req_idx   = work.snd.send_order.tail;
    end
    if (state == S_RETX) begin
      desc_req_valid             = retx_step == R_READ || retx_step == R_LINK;
      desc_req_write             = retx_step == R_LINK;
      desc_req_idx               = retx_step == R_LINK ? retx_prev : retx_idx;
      desc_req_mask              = '0;
      desc_req_mask[DESC_G_NEXT] = retx_step == R_LINK;
      desc_req_wdata.next        = retx_next;
    end
    if (state == S_SCAN) begin
      desc_req_valid             = scan_step == R_READ || scan_step == R_LINK || scan_fetch ||
          scan_read_ahead;
      desc_req_write             = scan_step == R_LINK;
      desc_req_idx               = scan_step == R_LINK ? scan_prev :
          scan_step == R_DECIDE ? scan_next : scan_step == R_WAIT ? desc_rsp_rdata.next : scan_idx;
      desc_req_mask              = '0;
      desc_req_mask[DESC_G_NEXT] = scan_step == R_LINK;
      desc_req_wdata.next        = scan_idx;
    end
  end

  assign desc_cur_go  = todo.desc_cur && desc_req_ready;
  assign desc_link_go = !todo.desc_cur && todo.desc_link && desc_req_ready;

  // Queue frees, so a received descriptor never holds up the next step
  isz_fifo #(
      .T    (pidx_t),
      .DEPTH(FREE_DEPTH)
  ) u_desc_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid((decide && cur_received) || retx_free || scan_free),
      .s_ready(free_room),
      .s_data (state == S_RETX ? retx_idx : state == S_SCAN ? scan_idx : cur_idx),
      .m_valid(desc_free_valid),
      .m_ready(desc_free_ready),
      .m_data (desc_free_idx),
      .level  (free_level)
  );

  always_comb begin
    itt_req_valid            = (todo.itt_read || todo.itt_write) && !itt_wait;
    itt_req_write            = todo.itt_write;
    itt_req_idx              = cur_new.st.itt_idx;
    itt_req_mask             = '0;
    itt_req_wdata            = itt_data;
    itt_req_wdata.dyn.state  = ITT_COMPLETE;
    itt_req_wdata.dyn.status = ST_RETRY_EXHAUSTED;
    if (todo.itt_write) itt_req_mask[ITT_G_DYN] = 1'b1;
    if (state == S_NOTE) begin
      itt_req_valid = note_step == 3'd0 && 32'(evt.note.itt_idx) < POOL_DEPTH;
      itt_req_write = 1'b0;
      itt_req_idx   = evt.note.itt_idx;
    end
  end

  // The note's ITT read shares the port, and is not a step operation
  assign itt_read_go  = itt_req_valid && todo.itt_read && !todo.itt_write && itt_req_ready;
  assign itt_write_go = itt_req_valid && todo.itt_write && itt_req_ready;

  always_comb begin
    ttt_req_valid = !ttt_wait && (todo.ttt_read || todo.ttt_entry || todo.ttt_prev ||
                                  todo.ttt_next);
    ttt_req_write = !todo.ttt_read;
    ttt_req_idx = cur_new.st.ttt_idx;
    ttt_req_mask = '0;
    ttt_req_wdata = ttt_data;
    if (todo.ttt_read) begin
      ttt_req_write = 1'b0;
    end else if (todo.ttt_entry) begin
      ttt_req_mask[TTT_G_DYN] = 1'b1;
      ttt_req_wdata.dyn.state = TTT_FREE;
    end else if (todo.ttt_prev) begin
      ttt_req_idx                   = ttt_data.list_prev;
      ttt_req_mask[TTT_G_LIST_NEXT] = 1'b1;
    end else begin
      ttt_req_idx                   = ttt_data.list_next;
      ttt_req_mask[TTT_G_LIST_PREV] = 1'b1;
    end
  end

  assign ttt_read_go  = ttt_req_valid && todo.ttt_read && ttt_req_ready;
  assign ttt_write_go = ttt_req_valid && !todo.ttt_read && ttt_req_ready;

  // Free the TTT entry only after its FREE state is written
  assign ttt_free_valid = todo.ttt_free && !todo.ttt_entry;
  assign ttt_free_idx   = cur_new.st.ttt_idx;
  assign ttt_free_go    = ttt_free_valid && ttt_free_ready;

  // Walk control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      note_step     <= '0;
      retx_step     <= R_READ;
      retx_count    <= '0;
      retx_prev_valid <= 1'b0;
      scan_step     <= R_READ;
      scan_done     <= 1'b0;
      scan_linking  <= 1'b0;
      scan_anchor   <= 1'b0;
      scan_ran      <= 1'b0;
      scan_cut      <= 1'b0;
      scan_ahead    <= 1'b0;
      sweep_due     <= 1'b0;
      tail_read     <= 1'b0;
      tail_done     <= 1'b0;
      tail_issued   <= 1'b0;
      active        <= 1'b0;
      steps         <= '0;
      issued        <= '0;
      walk_first    <= 1'b0;
      walk_end      <= 1'b0;
      progress      <= 1'b0;
      moved         <= 1'b0;
      stopped       <= 1'b0;
      limit_hit     <= 1'b0;
      failed        <= 1'b0;
      more          <= 1'b0;
      want_wake     <= 1'b0;
      want_query    <= 1'b0;
      fetch_pending <= 1'b0;
      read_out      <= 1'b0;
      read_discard  <= 1'b0;
      cur_valid     <= 1'b0;
      todo          <= '0;
      itt_wait      <= 1'b0;
      ttt_wait      <= 1'b0;
      finish_step   <= '0;
      cw_sent       <= 1'b0;
      cw_done       <= 1'b0;
      arm_want      <= 1'b0;
      arm_cancel    <= 1'b0;
    end else begin
      if (load) begin
        // Take the next granted event, straight after a release
        active <= load_view.ctl.state == CONN_ACTIVE;
        steps <= '0;
        issued <= head_read && desc_req_ready ? 4'd1 : 4'd0;
        read_out <= head_read && desc_req_ready;
        progress <= 1'b0;
        moved <= 1'b0;
        stopped <= 1'b0;
        limit_hit <= 1'b0;
        failed <= 1'b0;
        more <= 1'b0;
        want_wake <= 1'b0;
        want_query <= 1'b0;
        walk_first <= !pend_evt.note.valid && !load_view.snd.retx.valid;
        note_step <= '0;
        retx_step <= R_READ;
        retx_count <= '0;
        retx_prev_valid <= 1'b0;
        scan_step <= R_READ;
        scan_linking <= 1'b0;
        scan_anchor <= 1'b0;
        scan_ran <= 1'b0;
        scan_cut <= 1'b0;
        scan_ahead <= 1'b0;
        sweep_due <= 1'b0;
        tail_done <= 1'b0;
        fetch_pending <= load_view.snd.send_order.valid && !(head_read && desc_req_ready);
        walk_end <= !load_view.snd.send_order.valid;
        state         <= load_view.ctl.state != CONN_ACTIVE ? S_RELEASE :
            pend_evt.note.valid ? S_NOTE : load_view.snd.retx.valid ? S_RETX : S_WALK;
      end else begin
        // Pool operations of a decided step, in the walk and the scan
        if (desc_cur_go) todo.desc_cur <= 1'b0;
        if (desc_link_go) todo.desc_link <= 1'b0;
        if (itt_read_go) begin
          todo.itt_read <= 1'b0;
          itt_wait      <= 1'b1;
        end
        if (itt_rsp_valid && itt_wait) begin
          itt_wait       <= 1'b0;
          todo.itt_write <= itt_found;
        end
        if (itt_write_go) todo.itt_write <= 1'b0;
        if (ttt_read_go) begin
          todo.ttt_read <= 1'b0;
          ttt_wait      <= 1'b1;
        end
        if (ttt_rsp_valid && ttt_wait) begin
          ttt_wait <= 1'b0;
          todo.ttt_entry <= ttt_found;
          todo.ttt_free <= ttt_found;
          todo.ttt_prev  <= ttt_found && work.txn.ttt_list.head != cur_new.st.ttt_idx &&
            work.txn.ttt_list.tail != cur_new.st.ttt_idx;
          todo.ttt_next  <= ttt_found && work.txn.ttt_list.head != cur_new.st.ttt_idx &&
            work.txn.ttt_list.tail != cur_new.st.ttt_idx;
        end
        if (ttt_write_go) begin
          if (todo.ttt_entry) todo.ttt_entry <= 1'b0;
          else if (todo.ttt_prev) todo.ttt_prev <= 1'b0;
          else todo.ttt_next <= 1'b0;
        end
        if (ttt_free_go) todo.ttt_free <= 1'b0;

        case (state)
          S_NOTE: begin
            case (note_step)
              3'd0: if (itt_req_valid && itt_req_ready) note_step <= 3'd1;
              3'd1: if (itt_rsp_valid && note_itt_found) note_step <= 3'd2;
              3'd2: if (desc_req_ready) note_step <= 3'd3;
              3'd3: if (desc_rsp_valid && note_desc_found) note_step <= 3'd4;
              default: ;
            endcase
            if (note_leave) begin
              walk_first <= !work.snd.retx.valid;
              state      <= work.snd.retx.valid ? S_RETX : S_WALK;
            end
          end

          // Step along the retransmit list, reading each entry and unlinking a received one
          S_RETX: begin
            case (retx_step)
              R_READ: if (desc_req_ready) retx_step <= R_WAIT;
              R_WAIT: if (desc_rsp_valid) retx_step <= R_DECIDE;
              R_DECIDE: begin
                if (retx_go) begin
                  retx_count <= retx_count + 1'b1;
                  if (!retx_received) retx_prev_valid <= 1'b1;
                  if (retx_received && retx_prev_valid) begin
                    retx_step <= R_LINK;
                  end else if (retx_last || retx_count == 4'(MAX_STEPS - 1)) begin
                    walk_first <= 1'b1;
                    state      <= S_WALK;
                  end else begin
                    retx_step <= R_READ;
                  end
                end
              end
              default: begin
                if (desc_req_ready) begin
                  if (retx_done) begin
                    walk_first <= 1'b1;
                    state      <= S_WALK;
                  end else begin
                    retx_step <= R_READ;
                  end
                end
              end
            endcase
          end

          S_WALK: begin
            walk_first <= 1'b0;

            // Track the read in flight
            if (read_issue) begin
              issued        <= issued + 1'b1;
              fetch_pending <= 1'b0;
            end else if (rsp_has_next) begin
              fetch_pending <= 1'b1;
            end
            read_out <= read_issue || (read_out && !rsp_now);
            if (rsp_now && read_discard) read_discard <= 1'b0;
            if (rsp_keep) cur_valid <= 1'b1;

            // Decide the current descriptor
            if (decide) begin
              steps     <= steps + 1'b1;
              cur_valid <= 1'b0;
              if (cur_received) begin
                progress      <= 1'b1;
                todo.ttt_read <= cur.st.ptype == PT_PULL_DATA && ttt_in_range;
              end else if (lost) begin
                moved          <= 1'b1;
                want_wake      <= 1'b1;
                todo.desc_cur  <= 1'b1;
                todo.desc_link <= work.snd.retx.valid;
                if (exceeded && cur.dyn.resync) begin
                  failed <= 1'b1;
                end else if (exceeded) begin
                  todo.itt_read <= own_itt && itt_in_range;
                  todo.ttt_read <= cur.st.ptype == PT_PULL_DATA && ttt_in_range;
                end
              end else begin
                stopped       <= 1'b1;
                todo.desc_cur <= 1'b0;
              end

              // End the walk at a stop, an error, the list end or the step limit
              if (!popped || (lost && exceeded && cur.dyn.resync) ||
                cur_idx == work.snd.send_order.tail || steps == 4'(MAX_STEPS - 1)) begin
                walk_end      <= 1'b1;
                fetch_pending <= 1'b0;
                read_discard  <= read_issue || (read_out && !rsp_now);
                if (popped && cur_idx != work.snd.send_order.tail &&
                  !(lost && exceeded && cur.dyn.resync)) begin
                  limit_hit <= 1'b1;
                  more      <= 1'b1;
                end

                // A receipt walk that stops on its last step has no step left to scan, so it
                // goes on in a re-queued walk. A copy of an ended push may lie behind.
                if (!popped && cur_idx != work.snd.send_order.tail &&
                    steps == 4'(MAX_STEPS - 1) && evt.note.receipt.valid)
                  more <= 1'b1;
              end
            end

            if (walk_end && ops_done && !read_out) begin
              // Choose the timer request and settle the sender flags before the completion walk
              finish_step <= '0;
              cw_sent     <= 1'b0;
              cw_done     <= 1'b0;
              arm_want    <= 1'b0;
              arm_cancel  <= 1'b0;
              if (failed) begin
                arm_want   <= work.snd.retx_timer_armed;
                arm_cancel <= 1'b1;
              end else if (stopped || (!limit_hit && trailing)) begin
                arm_want   <= 1'b1;
                want_query <= query_now;
              end else if (!limit_hit) begin
                arm_want   <= work.snd.retx_timer_armed;
                arm_cancel <= 1'b1;
              end
              tail_read   <= stopped && cur_idx != work.snd.send_order.tail;
              tail_issued <= 1'b0;
              scan_ran    <= scan_start;
              scan_anchor <= evt.resume && work.snd.scan_valid;
              state       <= scan_start ? S_SCAN : S_TAIL;
            end
          end

          // Step on behind the kept head, unlinking each descriptor the peer reports received. A
          // walk that runs out of steps here re-queues itself to resume from its cursor, so every
          // re-queued walk reads descriptors that no walk of its chain has read.
          S_SCAN: begin
            case (scan_step)
              R_READ: if (desc_req_ready) scan_step <= R_WAIT;
              R_WAIT: begin
                if (desc_rsp_valid) begin
                  scan_step  <= R_DECIDE;
                  scan_ahead <= scan_read_ahead && desc_req_ready;
                end
              end
              R_DECIDE: begin
                if (scan_go) begin
                  steps       <= steps + 1'b1;
                  scan_done   <= scan_end;
                  scan_anchor <= 1'b0;
                  // Go on from the cursor in a re-queued walk while the scan may still find a
                  // reported descriptor
                  if (steps == 4'(MAX_STEPS - 1) && !scan_last &&
                      (scan_received || scan_onward)) begin
                    more     <= 1'b1;
                    scan_cut <= 1'b1;
                  end
                  if (scan_received) begin
                    scan_linking  <= 1'b1;
                    todo.ttt_read <= scan_pull;
                  end
                  if (scan_link_now) begin
                    scan_step <= R_LINK;
                  end else if (scan_end) begin
                    tail_read <= cur_idx != work.snd.send_order.tail;
                    state     <= S_TAIL;
                  end else begin
                    scan_step <= scan_ahead || desc_req_ready ? R_WAIT : R_READ;
                  end
                end
              end
              default: begin
                if (desc_req_ready) begin
                  scan_linking <= 1'b0;
                  if (scan_done) begin
                    tail_read <= cur_idx != work.snd.send_order.tail;
                    state     <= S_TAIL;
                  end else begin
                    scan_step <= R_READ;
                  end
                end
              end
            endcase
          end

          // Read the send time of the tail, from which the probe wait runs
          // Wait as well for the TTT free of pull data that the scan freed last
          S_TAIL: begin
            if (tail_sweep) begin
              sweep_due <= 1'b1;
              more      <= 1'b1;
            end
            if (desc_req_valid && desc_req_ready) tail_issued <= 1'b1;
            if (desc_rsp_valid) scan_ahead <= 1'b0;
            if (desc_rsp_valid && !scan_ahead) tail_done <= 1'b1;
            if ((!tail_read || tail_done || desc_rsp_valid) && !scan_ahead && ops_done)
              state <= S_FINISH;
          end

          S_FINISH: begin
            if (finish_step != FINISH_LAST) finish_step <= finish_step + 1'b1;
            if (finish_step == 3'd4 && probe_now) want_wake <= 1'b1;
            if (cw_req_valid && cw_req_ready) cw_sent <= 1'b1;
            if (cw_rsp_valid && cw_sent) begin
              cw_done <= 1'b1;
              more    <= more || cw_rsp_more;
            end
            if (hold_lifted) want_wake <= 1'b1;
            if (finish_done) state <= S_RELEASE;
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

  // Working context and step data
  always_ff @(posedge clk) begin
    if (gnt_valid && grant_direct) work <= gnt_ctx;
    if (load) begin
      evt <= pend_evt;
      work <= load_view;
      fetch_idx <= load_view.snd.send_order.head;
      read_idx <= load_view.snd.send_order.head;
      retx_idx <= load_view.snd.retx.head;
      rack_sum <= 25'(load_view.snd.rack_rtt) + 25'(params.reorder_window_ns);
      nack_age <= now_t1 - load_view.snd.last_ack_time;
      rto_base  <= {load_view.snd.srtt, 1'b0} > 25'(params.rto_min_ns) ?
          {load_view.snd.srtt, 1'b0} : 25'(params.rto_min_ns);
      probe_base <= {load_view.snd.srtt, 1'b0} > 25'(params.probe_min_ns) ?
          {load_view.snd.srtt, 1'b0} : 25'(params.probe_min_ns);
      sampled <= load_view.snd.rack_t1 != '0;
      sample_end <= load_view.snd.rack_t1 + t1_t'(load_view.snd.rack_rtt);
    end

    if (itt_rsp_valid && itt_wait) itt_data <= itt_rsp_rdata;
    if (ttt_rsp_valid && ttt_wait) begin
      ttt_data <= ttt_rsp_rdata;
      if (ttt_found) begin
        // Unlink the pull-data entry from the TTT list
        work.txn.ttt_count <= work.txn.ttt_count - 1'b1;
        if (work.txn.ttt_list.head == cur_new.st.ttt_idx && work.txn.ttt_list.tail == cur_new.st.ttt_idx)
          work.txn.ttt_list.valid <= 1'b0;
        else if (work.txn.ttt_list.head == cur_new.st.ttt_idx)
          work.txn.ttt_list.head <= ttt_rsp_rdata.list_next;
        else if (work.txn.ttt_list.tail == cur_new.st.ttt_idx)
          work.txn.ttt_list.tail <= ttt_rsp_rdata.list_prev;
      end
    end

    case (state)
      // Clear the count of the refused copy and hold it until rto_min_ns from now. The send time
      // keeps the end of the hold, because the refused copy never draws an echo.
      S_NOTE: begin
        if (note_step == 3'd1 && itt_rsp_valid) note_desc_idx <= itt_rsp_rdata.dyn.desc_idx;
        if (note_step == 3'd3 && desc_rsp_valid) begin
          note_entry                <= desc_rsp_rdata;
          note_entry.dyn.retx_count <= '0;
          note_entry.dyn.send_t1    <= hold_t1;
          note_entry.dyn.order_hold <= 1'b1;
        end
      end

      S_TAIL: begin
        // Leave the cursor at the last kept descriptor of a scan that ran out of steps or that
        // stopped short of a reported tail
        if (scan_ran) begin
          work.snd.scan_valid <= scan_cut || sweep_due || tail_sweep;
          work.snd.scan_from  <= scan_prev;
        end

        // The head is lost at the earlier of its RACK loss time and its timeout
        loss_wait <= cur_before_rack && 32'(rack_sum) < (progress ? 32'(rto_base) : rto) ?
            t1_t'(rack_sum) : (progress ? t1_t'(rto_base) : rto);
        if (!tail_read) begin
          tail_t1       <= cur.dyn.send_t1;
          tail_received <= tail_passed(cur);
        end else if (desc_rsp_valid && !scan_ahead) begin
          tail_t1       <= desc_rsp_rdata.dyn.send_t1;
          tail_received <= judge_received || tail_passed(desc_rsp_rdata);
        end
      end

      S_RETX: begin
        if (retx_step == R_WAIT && desc_rsp_valid) begin
          // Pull data keeps its TTT entry until the send-order walk frees both
          retx_received <= judge_received && desc_rsp_rdata.st.ptype != PT_PULL_DATA;
          retx_next     <= desc_rsp_rdata.next;
          retx_last     <= retx_idx == work.snd.retx.tail;
        end
        if (retx_go) begin
          retx_idx <= retx_next;
          if (!retx_received) begin
            retx_prev <= retx_idx;
          end else if (!retx_prev_valid) begin
            work.snd.retx.head <= retx_next;
            if (retx_last) work.snd.retx.valid <= 1'b0;
          end else if (retx_last) begin
            work.snd.retx.tail <= retx_prev;
          end
        end
      end

      S_SCAN: begin
        // The cursor that a resumed walk starts from is kept, whatever the peer reports now
        if (scan_step == R_WAIT && desc_rsp_valid) begin
          scan_received <= !scan_anchor && judge_received;
          scan_onward   <= scan_anchor || pass_kept(desc_rsp_rdata);
          scan_pull     <= desc_rsp_rdata.st.ptype == PT_PULL_DATA &&
              32'(desc_rsp_rdata.st.ttt_idx) < POOL_DEPTH;
          scan_ttt_idx  <= desc_rsp_rdata.st.ttt_idx;
          scan_next     <= desc_rsp_rdata.next;
          scan_last     <= scan_idx == work.snd.send_order.tail;
        end
        // A freed tail was the newest packet in flight, so its probe is no longer owed
        if (scan_go && scan_received) begin
          scan_idx           <= scan_next;
          cur_new.st.ttt_idx <= scan_ttt_idx;
          if (scan_last) begin
            work.snd.send_order.tail <= scan_prev;
            work.snd.probe_pending   <= 1'b0;
          end
        end

        // A kept descriptor becomes the link target once the link before it is written
        if ((scan_go && !scan_received && !scan_linking) ||
            (scan_step == R_LINK && desc_req_ready && !scan_received)) begin
          scan_prev <= scan_idx;
          scan_idx  <= scan_next;
        end
      end

      S_WALK: begin
        if (walk_first) begin
          rack_limit <= now_t1 - t1_t'(rack_sum);
          rto <= (56'(rto_base) << work.snd.rto_backoff) > 56'(32'hffff_ffff) ? 32'hffff_ffff :
              t1_t'(56'(rto_base) << work.snd.rto_backoff);
        end
        if (read_issue) read_idx <= issue_idx;
        if (rsp_has_next && !read_issue) fetch_idx <= desc_rsp_rdata.next;
        if (rsp_keep) begin
          cur_idx         <= read_idx;
          cur             <= desc_rsp_rdata;
          cur_received    <= judge_received;
          cur_before_rack <= judge_before_rack;
          cur_expired     <= judge_expired;
          cur_hold_over   <= judge_hold_over;
          cur_age         <= judge_age;
        end

        if (decide) begin
          cur_new  <= cur;
          op_idx    <= cur_idx;
          op_static <= lost && exceeded && !cur.dyn.resync;
          link_idx <= work.snd.retx.tail;
          if (popped) begin
            // Pop the send-order head
            work.snd.send_order.head <= cur.next;
            if (work.snd.send_order.tail == cur_idx) work.snd.send_order.valid <= 1'b0;
            if (work.snd.scan_from == cur_idx) work.snd.scan_valid <= 1'b0;
          end
          if (cur_received) begin
            work.snd.rto_backoff <= '0;
          end else if (lost) begin
            // Append to the retransmit list
            work.snd.retx.tail  <= cur_idx;
            work.snd.retx.valid <= 1'b1;
            if (!work.snd.retx.valid) work.snd.retx.head <= cur_idx;
            if (rto_lost && work.snd.rto_backoff < MAX_BACKOFF)
              work.snd.rto_backoff <= work.snd.rto_backoff + 1'b1;
            cur_new.dyn.on_retx    <= 1'b1;
            cur_new.dyn.order_hold <= 1'b0;
            cur_new.dyn.retx_count <= count_next;
            if (exceeded && cur.dyn.resync) begin
              // Stop traffic now and leave the generation bump to the reclaim walk
              work.ctl.state <= CONN_RECLAIMING;
            end else if (exceeded) begin
              // Turn the packet into a resync for the same PSN. The retry bit tells the scheduler
              // that it closes pull data, and the TTT entry of pull data is freed now.
              cur_new.st.ptype       <= PT_RESYNC;
              cur_new.dyn.resync     <= 1'b1;
              cur_new.dyn.retx_count <= '0;
              cur_new.dyn.retry      <= cur.st.ptype == PT_PULL_DATA;
            end
          end
        end

        if (walk_end && ops_done && !read_out) begin
          scan_prev <= cur_idx;
          scan_idx  <= evt.resume && work.snd.scan_valid ? work.snd.scan_from : cur.next;
          if (!failed && !limit_hit) begin
            // Leave the timer to a resend waiting on the retransmit list, so its timeout runs from
            // its own send and not from the lost-NACK time
            work.snd.retx_timer_armed <= stopped || (trailing && !work.snd.retx.valid);

            // A probe is owed only while packets are in flight
            if (!work.snd.send_order.valid) work.snd.probe_pending <= 1'b0;

            // Send the query, and wait the timeout again before the next one
            if (query_now) begin
              work.snd.query_pending <= 1'b1;
              work.snd.last_ack_time <= now_t1;
            end
          end else if (failed) begin
            work.snd.retx_timer_armed <= 1'b0;
          end
        end
      end

      // Work out the deadline while the completion walk runs. It is the earlier of the head's
      // loss time and, while the base trails, the lost-NACK time.
      S_FINISH: begin
        case (finish_step)
          3'd0: begin
            // A walk that freed a received packet has returned the timeout to its base value
            arm_t1  <= cur.dyn.send_t1 + (cur.dyn.order_hold ? '0 : loss_wait);
            nack_t1 <= work.snd.last_ack_time + t1_t'(params.lost_nack_timeout_ns);
            // The probe wait runs from the later of the last sample's ACK and the last send
            probe_ref <= sampled && t1_before_eq(tail_t1, sample_end) ? sample_end : tail_t1;
          end
          3'd1: begin
            arm_gap  <= arm_t1 - now_t1;
            nack_gap <= nack_t1 - now_t1;
            probe_t1 <= probe_ref + t1_t'(probe_base);
          end
          3'd2: begin
            if (arm_gap[T1_W-1]) arm_gap <= '0;
            if (nack_gap[T1_W-1]) nack_gap <= '0;
            probe_gap <= probe_t1 - now_t1;
          end
          3'd3: begin
            if (!stopped || (trailing && nack_gap < arm_gap)) arm_gap <= nack_gap;
            probe_due <= probe_gap[T1_W-1] || probe_gap == '0;
            if (probe_gap[T1_W-1]) probe_gap <= '0;
          end
          3'd4: begin
            // Ask for the probe and wait a whole probe time after it, or wait for the probe time
            if (probe_now) work.snd.probe_pending <= 1'b1;
            if (stopped && !failed && !tail_received) begin
              if (probe_now || work.snd.probe_pending) begin
                if (t1_t'(probe_base) < arm_gap) arm_gap <= t1_t'(probe_base);
              end else if (probe_gap < arm_gap) begin
                arm_gap <= probe_gap;
              end
            end
            // With no probe in the deadline, the next send arms the timer for a walk at once
            if (stopped && tail_received) work.snd.retx_timer_armed <= 1'b0;
          end
          3'd5: arm_deadline <= now + time_t'(arm_gap);
          default: ;
        endcase
        if (cw_rsp_valid && cw_sent) work.txn <= cw_rsp_txn;
        if (receipt_done) begin
          work.snd.receipt_walks <= work.snd.receipt_walks - 1'b1;
          if (work.snd.receipt_walks == 4'd1) work.snd.ended_hold <= 1'b0;
        end
      end

      default: ;
    endcase
  end

  // Completion walk on the context as the walk leaves it
  assign cw_req_valid = state == S_FINISH && !cw_sent;
  assign cw_req_conn = evt.conn;
  assign cw_req_ctx = work;

  // Release and post the results
  assign rel_valid = state == S_RELEASE;
  assign rel_conn = evt.conn;
  assign rel_ctx = work;

  always_comb begin
    rel_mask = '0;
    if (active) begin
      rel_mask[SEG_SND] = 1'b1;
      rel_mask[SEG_TXN] = 1'b1;
      rel_mask[SEG_CTL] = failed;
    end
  end

  assign requeue_push    = rel_valid && active && more;
  assign requeue_in.conn = evt.conn;
  assign requeue_in.fire = 1'b0;
  assign requeue_in.resume = scan_cut || (sweep_due && scan_ran) || (evt.resume && !scan_ran);
  assign requeue_in.sweep = sweep_due || evt.sweep;
  // Keep the walk's receipt, whose retry may lie in the part left to walk
  always_comb begin
    requeue_in.note         = '0;
    requeue_in.note.receipt = evt.note.receipt;
  end

  // Wake the ACK class for the query while the lock is held, and the data class at release
  logic query_wake;

  assign query_wake      = state == S_FINISH && finish_step == 3'd0 && want_query;
  assign wake_push       = query_wake || (rel_valid && active && want_wake);
  assign wake_in.conn    = evt.conn;
  assign wake_in.ack     = query_wake;

  assign arm_push        = rel_valid && active && arm_want;
  assign reclaim_push    = rel_valid && active && failed;
  assign arm_in.order    = order;
  assign arm_in.id       = {evt.conn, TK_RETX};
  assign arm_in.cancel   = arm_cancel;
  assign arm_in.deadline = arm_deadline;

  isz_fifo #(
      .T    (loss_evt_t),
      .DEPTH(OUT_DEPTH)
  ) u_requeue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(requeue_push),
      .s_ready(requeue_push_ready),
      .s_data (requeue_in),
      .m_valid(requeue_valid),
      .m_ready(requeue_pop),
      .m_data (requeue_out),
      .level  (requeue_level)
  );

  isz_fifo #(
      .T    (wake_t),
      .DEPTH(WAKE_DEPTH)
  ) u_wake_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wake_push),
      .s_ready(wake_push_ready),
      .s_data (wake_in),
      .m_valid(wake_valid),
      .m_ready(wake_ready),
      .m_data (wake),
      .level  (wake_level)
  );

  isz_fifo #(
      .T    (arm_t),
      .DEPTH(OUT_DEPTH)
  ) u_arm_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(arm_push),
      .s_ready(arm_push_ready),
      .s_data (arm_in),
      .m_valid(arm_valid),
      .m_ready(arm_ready),
      .m_data (arm),
      .level  (arm_level)
  );

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(OUT_DEPTH)
  ) u_reclaim_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(reclaim_push),
      .s_ready(reclaim_push_ready),
      .s_data (evt.conn),
      .m_valid(reclaim_valid),
      .m_ready(reclaim_ready),
      .m_data (reclaim_conn),
      .level  (reclaim_level)
  );

  // Counters and error-queue entries
  always_comb begin
    cnt = '0;
    cnt[CNT_STALE_TIMER] = evt.fire && ((state == S_RELEASE && !active) ||
        (state == S_WALK && walk_end && ops_done && !read_out && !progress && !moved &&
         !stopped && !limit_hit && !failed && !trailing));
    errq_valid = decide && lost && exceeded;
    errq.code = cur.dyn.resync ? EQ_RESYNC_FAILED : EQ_RETRY_LIMIT;
    errq.conn = evt.conn;
    errq.psn = cur.st.psn;
    errq.rsn = cur.st.rsn;
    errq.stamp = now_t1;
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> pend_valid && !pend_granted);

  a_direct_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid && grant_direct |=> state == S_IDLE);

  a_grant_conn :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> gnt_conn == pend_evt.conn);

  a_outputs_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!requeue_push || requeue_push_ready) && (!wake_push || wake_push_ready) &&
      (!arm_push || arm_push_ready) && (!reclaim_push || reclaim_push_ready));

  a_desc_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      desc_rsp_valid |-> read_out || (state == S_NOTE && note_step == 3'd3) ||
      (state == S_RETX && retx_step == R_WAIT) || (state == S_SCAN && scan_step == R_WAIT) ||
      (state == S_TAIL && (tail_issued || scan_ahead)));

  a_read_ahead_decides :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == S_SCAN && scan_step == R_DECIDE && scan_ahead |-> scan_go && !scan_link_now);

  a_response_lands_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rsp_keep |-> !cur_valid);

  a_itt_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itt_rsp_valid |-> itt_wait || (state == S_NOTE && note_step == 3'd1));

  a_ttt_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ttt_rsp_valid |-> ttt_wait);

  a_frees_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(free_level) <= MAX_STEPS);

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) steps <= 4'(MAX_STEPS));

  a_ops_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      todo != '0 |-> state inside {S_WALK, S_SCAN, S_TAIL});

  a_hold_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load && load_view.snd.ended_hold |-> load_view.snd.receipt_walks != '0);

  a_sweep_reaches_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scan_go && scan_end && evt.sweep |-> scan_last || steps == 4'(MAX_STEPS - 1));

  a_walk_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cw_req_valid |-> active);
`endif

endmodule
