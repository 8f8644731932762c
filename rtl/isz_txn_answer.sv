// Target answer engine

module isz_txn_answer #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type rsp_t = isz_pkg::ulp_rsp_t,
    parameter int SLOTS = 4,
    parameter int OUTPUT_CREDITS = 4,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    input  isz_pkg::time_t                                   now,
    // ULP answers
    input  logic                                             rsp_valid,
    output logic                                             rsp_ready,
    input  rsp_t                                             rsp,
    // Context lock
    output logic                                             acq_valid,
    input  logic                                             acq_ready,
    output isz_pkg::conn_t                                   acq_conn,
    input  logic                                             gnt_valid,
    input  isz_pkg::conn_t                                   gnt_conn,
    input  isz_txn_pkg::ulp_view_t                           gnt_ctx,
    output logic                                             rel_valid,
    input  logic                                             rel_ready,
    output isz_pkg::conn_t                                   rel_conn,
    output isz_pkg::seg_mask_t                               rel_mask,
    output isz_pkg::ctx_rcv_t                                rel_rcv,
    output isz_pkg::ctx_rwin_t                               rel_rwin,
    output isz_pkg::ctx_txn_t                                rel_txn,
    // TTT access
    output logic                                             ttt_valid,
    input  logic                                             ttt_ready,
    output logic                                             ttt_write,
    output isz_pkg::pidx_t                                   ttt_idx,
    output logic                   [isz_pkg::TTT_GROUPS-1:0] ttt_mask,
    output isz_pkg::ttt_t                                    ttt_wdata,
    input  logic                                             ttt_rsp_valid,
    input  isz_pkg::ttt_t                                    ttt_rsp_rdata,
    // Output queues
    output logic                                             wake_valid,
    output isz_pkg::wake_t                                   wake_data,
    input  logic                                             wake_popped,
    output logic                                             arm_valid,
    output isz_pkg::arm_t                                    arm_data,
    input  logic                                             arm_popped,
    output logic                                             free_valid,
    output isz_pkg::pidx_t                                   free_data,
    input  logic                                             free_popped,
    output logic                                             held_valid,
    output isz_pkg::conn_t                                   held_conn,
    input  logic                                             held_popped,
    // Stale answer count
    output logic                                             stale
);

  import isz_pkg::*;

  localparam int POOL_DEPTH = pool_entries(CFG);
  localparam int PTR_W = $clog2(SLOTS);
  localparam int WAIT_DEPTH = 4;
  localparam int WAIT_LEVEL_W = $clog2(WAIT_DEPTH + 1);
  localparam int DATA_DEPTH = 2;
  localparam int DATA_LEVEL_W = $clog2(DATA_DEPTH + 1);
  localparam int DELAY_NS_W = DELAY_W + 10;
  localparam int WRITES = 3;
  localparam int ONES_W = $clog2(DATA_WIN + 1);
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);

  typedef logic [PTR_W:0] ptr_t;

  typedef struct packed {
    rsp_t                  rsp;
    conn_t                 conn;
    logic [DELAY_NS_W-1:0] delay_ns;
  } answer_t;

  typedef struct packed {
    conn_t     conn;
    logic      ordered;
    ctx_rcv_t  rcv;
    ctx_rwin_t rwin;
    ctx_txn_t  txn;
  } lock_ctx_t;

  typedef struct packed {
    pidx_t                 idx;
    logic [TTT_GROUPS-1:0] mask;
    pidx_t                 link;
  } ttt_write_t;

  function automatic logic [ONES_W-1:0] trailing_ones(logic [DATA_WIN-1:0] bits);
    logic [ONES_W-1:0] count;
    count = ONES_W'(DATA_WIN);
    for (int i = DATA_WIN - 1; i >= 0; i--) begin
      if (!bits[i]) count = ONES_W'(i);
    end
    return count;
  endfunction

  function automatic time_t deadline_of(t1_t due, time_t at);
    if (t1_before_eq(due, at[T1_W-1:0])) return at;
    return {at[TIME_W-1:T1_W] + (TIME_W - T1_W)'(due < at[T1_W-1:0]), due};
  endfunction

  // Input register
  logic front_valid;
  logic front_ready;
  rsp_t front;
  logic skid_ready;

  assign rsp_ready = skid_ready && init_done;

  isz_skid #(
      .T(rsp_t)
  ) u_rsp_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsp_valid && init_done),
      .s_ready(skid_ready),
      .s_data (rsp),
      .m_valid(front_valid),
      .m_ready(front_ready),
      .m_data (front)
  );

  // Track reads on the shared port
  typedef struct packed {
    logic valid;
    logic early;
  } flight_t;

  flight_t                    flight_1;
  flight_t                    flight_2;
  answer_t                    early_1;
  answer_t                    early_2;
  logic                       early_read;
  logic                       locked_read;
  logic                       entry_write;
  logic                       port_take;

  // Check the answer before locking its connection
  logic                       front_in_range;
  logic                       waiting_ready;
  logic                       waiting_valid;
  answer_t                    waiting;
  answer_t                    checked;
  logic    [WAIT_LEVEL_W-1:0] waiting_level;
  logic    [             1:0] early_count;
  logic                       early_room;
  logic                       early_fresh;
  logic                       early_push;
  logic                       early_drop;
  logic                       acquire;

  assign front_in_range = 32'(front.ttt_idx) < POOL_DEPTH;
  assign early_count = 2'(flight_1.valid && flight_1.early) + 2'(flight_2.valid && flight_2.early);
  assign early_room = 32'(waiting_level) + 32'(early_count) < WAIT_DEPTH;
  assign early_drop = front_valid && !front_in_range;
  assign front_ready = early_drop || (early_read && port_take);

  assign early_fresh = ttt_rsp_rdata.st.atag == early_2.rsp.atag &&
                       (ttt_rsp_rdata.dyn.state == TTT_WITH_ULP ||
                        ttt_rsp_rdata.dyn.state == TTT_CLOSED);
  assign early_push = flight_2.valid && flight_2.early && early_fresh;

  always_comb begin
    checked      = early_2;
    checked.conn = ttt_rsp_rdata.st.conn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_1 <= '0;
      flight_2 <= '0;
    end else begin
      flight_1.valid <= port_take && !ttt_write;
      flight_1.early <= early_read;
      flight_2       <= flight_1;
    end
  end

  always_ff @(posedge clk) begin
    early_1.rsp <= front;
    early_1.conn <= '0;
    // Convert the RNR delay from microseconds
    early_1.delay_ns <= (DELAY_NS_W'(front.rnr_delay) << 10) -
        (DELAY_NS_W'(front.rnr_delay) << 4) - (DELAY_NS_W'(front.rnr_delay) << 3);
    early_2 <= early_1;
  end

  isz_fifo_ram #(
      .T             (answer_t),
      .DEPTH         (WAIT_DEPTH),
      .MACRO_MIN_BITS(256)
  ) u_waiting (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(early_push),
      .s_ready(waiting_ready),
      .s_data (checked),
      .m_valid(waiting_valid),
      .m_ready(acquire),
      .m_data (waiting),
      .level  (waiting_level)
  );

  // Output credits
  logic [CREDIT_W-1:0] wake_credits;
  logic [CREDIT_W-1:0] arm_credits;
  logic [CREDIT_W-1:0] free_credits;
  logic [CREDIT_W-1:0] held_credits;
  logic                credits_ok;

  assign credits_ok = wake_credits != '0 && arm_credits != '0 && free_credits != '0 &&
                      held_credits != '0;

  // Answers under lock, oldest first
  typedef struct packed {
    conn_t conn;
    pidx_t ttt_idx;
  } slot_t;

  slot_t slots      [SLOTS];
  ptr_t  tail_ptr;
  ptr_t  grant_ptr;
  ptr_t  read_ptr;
  ptr_t  decide_ptr;
  ptr_t  head_ptr;
  logic  slots_full;

  assign slots_full = (tail_ptr - head_ptr) == ptr_t'(SLOTS);
  assign acq_valid  = waiting_valid && !slots_full && credits_ok;
  assign acq_conn   = waiting.conn;
  assign acquire    = acq_valid && acq_ready;

  // Keep the answers and the granted views in RAMs until they are decided. The decide
  // stage reads them no earlier than the fourth cycle after the write, because the grant
  // comes after the acquire and the entry is read again after the grant.
  lock_ctx_t             granted;
  lock_ctx_t             lock;
  answer_t               answer;
  logic                  load;
  logic      [PTR_W-1:0] decide_next;

  assign granted.conn    = gnt_conn;
  assign granted.ordered = gnt_ctx.ctl.ordered;
  assign granted.rcv     = gnt_ctx.rcv;
  assign granted.rwin    = gnt_ctx.rwin;
  assign granted.txn     = gnt_ctx.txn;
  assign decide_next     = decide_ptr[PTR_W-1:0] + PTR_W'(load);

  always_ff @(posedge clk) begin
    if (acquire) begin
      slots[tail_ptr[PTR_W-1:0]].conn    <= waiting.conn;
      slots[tail_ptr[PTR_W-1:0]].ttt_idx <= waiting.rsp.ttt_idx;
    end
  end

  isz_ram_1r1w #(
      .DEPTH         (SLOTS),
      .WIDTH         ($bits(answer_t)),
      .MACRO_MIN_BITS(256)
  ) u_answers (
      .clk  (clk),
      .re   (1'b1),
      .raddr(decide_next),
      .rdata(answer),
      .we   (acquire),
      .waddr(tail_ptr[PTR_W-1:0]),
      .wdata(waiting)
  );

  isz_ram_1r1w #(
      .DEPTH         (SLOTS),
      .WIDTH         ($bits(lock_ctx_t)),
      .MACRO_MIN_BITS(256)
  ) u_locks (
      .clk  (clk),
      .re   (1'b1),
      .raddr(decide_next),
      .rdata(lock),
      .we   (gnt_valid),
      .waddr(grant_ptr[PTR_W-1:0]),
      .wdata(granted)
  );

  // Read the entry again under the lock
  logic                    data_ready;
  logic                    data_valid;
  ttt_t                    data_entry;
  logic [DATA_LEVEL_W-1:0] data_level;
  logic [             1:0] reread_count;
  logic                    reread_room;
  logic                    reread_want;

  assign reread_count = 2'(flight_1.valid && !flight_1.early) +
                        2'(flight_2.valid && !flight_2.early);
  assign reread_room = 32'(data_level) + 32'(reread_count) < DATA_DEPTH;
  assign reread_want = read_ptr != grant_ptr && reread_room;

  isz_fifo #(
      .T    (ttt_t),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flight_2.valid && !flight_2.early),
      .s_ready(data_ready),
      .s_data (ttt_rsp_rdata),
      .m_valid(data_valid),
      .m_ready(load),
      .m_data (data_entry),
      .level  (data_level)
  );

  // Decide stage
  ttt_t                    e;
  pidx_t                   idx;
  logic                    fresh;
  logic                    closed;
  logic                    push;
  logic                    success;
  logic                    rnr;
  logic                    act_free;
  logic                    act_ack;
  logic                    act_nack;
  logic                    act_pull;
  logic                    act_wait;
  logic                    block_set;
  logic                    block_clear;
  logic                    is_head;
  logic                    is_tail;
  psn_t                    ack_delta;
  ttt_write_t              plan_write  [WRITES];
  logic       [WRITES-1:0] plan_need;
  ttt_dyn_t                plan_dyn;

  assign e = data_entry;
  assign idx = answer.rsp.ttt_idx;

  // Classify the answer against the entry
  assign fresh = e.st.atag == answer.rsp.atag && e.st.conn == answer.conn &&
                 (e.dyn.state == TTT_WITH_ULP || e.dyn.state == TTT_CLOSED);
  assign closed = e.dyn.state == TTT_CLOSED;
  assign push = e.st.op == OP_PUSH;
  assign success = answer.rsp.kind == RSP_SUCCESS;
  assign rnr = answer.rsp.kind == RSP_RNR;
  assign act_free = fresh && (closed || (push && success));
  assign act_ack = fresh && !closed && push && success;
  assign act_nack = fresh && !closed && push && !success;
  assign act_pull = fresh && !closed && !push && !rnr;
  assign act_wait = fresh && !closed && !push && rnr;

  // Hold later RSNs behind an RNR on an ordered connection
  assign block_set = fresh && !closed && rnr && lock.ordered && (!lock.rcv.rnr_blocked || psn_lt(
      e.st.rsn, lock.rcv.rnr_blocked_rsn
  ));
  assign block_clear = fresh && (closed || !rnr) && lock.rcv.rnr_blocked &&
                       e.st.rsn == lock.rcv.rnr_blocked_rsn;

  assign is_head = idx == lock.txn.ttt_list.head;
  assign is_tail = idx == lock.txn.ttt_list.tail;
  assign ack_delta = e.st.psn - lock.rwin.ack_base;

  // Plan the entry writes: neighbour links first, the entry last
  always_comb begin
    for (int w = 0; w < WRITES; w++) plan_write[w] = '0;
    plan_need = '0;

    if (act_free && !is_head && !is_tail) begin
      plan_need[0] = 1'b1;
      plan_write[0].idx = e.list_prev;
      plan_write[0].mask[TTT_G_LIST_NEXT] = 1'b1;
      plan_write[0].link = e.list_next;
      plan_need[1] = 1'b1;
      plan_write[1].idx = e.list_next;
      plan_write[1].mask[TTT_G_LIST_PREV] = 1'b1;
      plan_write[1].link = e.list_prev;
    end
    if (act_nack && lock.rcv.nack.valid) begin
      plan_need[0] = 1'b1;
      plan_write[0].idx = lock.rcv.nack.tail;
      plan_write[0].mask[TTT_G_NACK_NEXT] = 1'b1;
      plan_write[0].link = idx;
    end
    if (act_pull && lock.txn.pull_data_q.valid) begin
      plan_need[0] = 1'b1;
      plan_write[0].idx = lock.txn.pull_data_q.tail;
      plan_write[0].mask[TTT_G_WORK_NEXT] = 1'b1;
      plan_write[0].link = idx;
    end
    if (act_wait && lock.txn.target_rnr_q.valid) begin
      plan_need[0] = 1'b1;
      plan_write[0].idx = lock.txn.target_rnr_q.tail;
      plan_write[0].mask[TTT_G_WORK_NEXT] = 1'b1;
      plan_write[0].link = idx;
    end

    plan_need[2] = fresh;
    plan_write[2].idx = idx;
    plan_write[2].mask[TTT_G_DYN] = 1'b1;
    plan_write[2].mask[TTT_G_NACK_PREV] = act_nack;
    plan_write[2].link = lock.rcv.nack.tail;
  end

  // Plan the new entry state
  always_comb begin
    plan_dyn = e.dyn;
    if (act_free) plan_dyn.state = TTT_FREE;
    if (act_nack) begin
      plan_dyn.state     = TTT_NACKED;
      plan_dyn.nack_kind = rnr ? NK_RNR : NK_CIE;
      plan_dyn.code      = rnr ? '0 : answer.rsp.code;
      plan_dyn.delay     = answer.rsp.rnr_delay;
      plan_dyn.nack_sent = 1'b0;
    end
    if (act_pull) begin
      plan_dyn.state        = TTT_PULL_QUEUED;
      plan_dyn.reply_handle = answer.rsp.handle;
      plan_dyn.reply_length = success ? answer.rsp.length : '0;
      plan_dyn.code         = success ? '0 : answer.rsp.code;
    end
    if (act_wait) begin
      plan_dyn.state = TTT_RNR_WAIT;
      plan_dyn.delay = answer.rsp.rnr_delay;
      plan_dyn.due   = now[T1_W-1:0] + T1_W'(answer.delay_ns);
    end
  end

  // Apply stage
  logic                      p_busy;
  logic                      p_fresh;
  logic       [   PTR_W-1:0] p_slot;
  ttt_write_t                p_write             [WRITES];
  logic       [  WRITES-1:0] p_need;
  logic       [  WRITES-1:0] p_written;
  ttt_dyn_t                  p_dyn;
  seg_mask_t                 p_mask;
  list_t                     p_ttt_list;
  logic       [    POOL_W:0] p_ttt_count;
  list_t                     p_pull_data_q;
  list_t                     p_target_rnr_q;
  logic                      p_ack_owed;
  list_t                     p_nack;
  pidx_t                     p_nack_cursor;
  logic                      p_nack_cursor_valid;
  logic                      p_rnr_blocked;
  rsn_t                      p_rnr_blocked_rsn;
  psn_t                      p_ack_base;
  logic       [DATA_WIN-1:0] p_ack_bitmap;
  logic       [  ONES_W-1:0] p_ones;
  logic                      p_wake;
  logic                      p_wake_ack;
  logic                      p_arm;
  logic                      p_arm_now;
  logic                      p_free;
  logic                      p_held;
  logic                      p_stale;
  logic       [  WRITES-1:0] write_left;
  logic       [  WRITES-1:0] write_pick;
  logic                      finish;

  assign load = data_valid && (!p_busy || finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_busy    <= 1'b0;
      p_fresh   <= 1'b0;
      p_need    <= '0;
      p_written <= '0;
    end else begin
      p_fresh <= load;
      if (load) begin
        p_busy    <= 1'b1;
        p_need    <= plan_need;
        p_written <= '0;
      end else if (finish) begin
        p_busy <= 1'b0;
        p_need <= '0;
      end else if (entry_write && port_take) begin
        p_written <= p_written | write_pick;
      end
    end
  end

  lock_ctx_t p_lock;

  always_ff @(posedge clk) begin
    if (load) begin
      p_slot <= decide_ptr[PTR_W-1:0];
      p_lock <= lock;
      for (int w = 0; w < WRITES; w++) p_write[w] <= plan_write[w];
      p_dyn <= plan_dyn;
      p_mask <= '0;
      p_mask[SEG_RWIN] <= act_ack;
      p_mask[SEG_RCV] <= act_ack || act_nack || block_set || block_clear;
      p_mask[SEG_TXN] <= act_free || act_pull || act_wait;

      // Unlink a freed entry from the TTT list
      p_ttt_list <= lock.txn.ttt_list;
      p_ttt_count <= lock.txn.ttt_count - (POOL_W + 1)'(act_free);
      if (act_free) begin
        if (is_head && is_tail) p_ttt_list.valid <= 1'b0;
        else if (is_head) p_ttt_list.head <= e.list_next;
        else if (is_tail) p_ttt_list.tail <= e.list_prev;
      end

      // Append to the pull-data or target RNR queue
      p_pull_data_q <= lock.txn.pull_data_q;
      if (act_pull) begin
        p_pull_data_q.tail <= idx;
        if (!lock.txn.pull_data_q.valid) p_pull_data_q <= '{head: idx, tail: idx, valid: 1'b1};
      end
      p_target_rnr_q <= lock.txn.target_rnr_q;
      if (act_wait) begin
        p_target_rnr_q.tail <= idx;
        if (!lock.txn.target_rnr_q.valid) p_target_rnr_q <= '{head: idx, tail: idx, valid: 1'b1};
      end

      // Owe the ACK or the NACK
      p_ack_owed <= lock.rcv.ack_owed || act_ack;
      p_nack <= lock.rcv.nack;
      p_nack_cursor <= lock.rcv.nack_cursor;
      p_nack_cursor_valid <= lock.rcv.nack_cursor_valid;
      if (act_nack) begin
        p_nack.tail <= idx;
        if (!lock.rcv.nack.valid) p_nack <= '{head: idx, tail: idx, valid: 1'b1};
        if (!lock.rcv.nack_cursor_valid) begin
          p_nack_cursor       <= idx;
          p_nack_cursor_valid <= 1'b1;
        end
      end

      // Track the ordered-delivery block
      p_rnr_blocked <= (lock.rcv.rnr_blocked && !block_clear) || block_set;
      p_rnr_blocked_rsn <= block_set ? e.st.rsn : lock.rcv.rnr_blocked_rsn;

      // Set the acknowledged bit
      p_ack_base <= lock.rwin.ack_base;
      p_ack_bitmap <= lock.rwin.ack_bitmap;
      if (act_ack && ack_delta < PSN_W'(DATA_WIN)) p_ack_bitmap[ack_delta[DWIN_W-2:0]] <= 1'b1;

      p_wake <= act_ack || act_nack || act_pull;
      p_wake_ack <= !act_pull;
      // One timer serves both RNR queues. Arm it for now when the initiator queue also
      // waits, so the fire re-arms for the earlier of the two heads.
      p_arm <= act_wait && !lock.txn.target_rnr_q.valid;
      p_arm_now <= lock.txn.rnr_q.valid;
      p_free <= act_free;
      // Let the held-list walk find the new lowest waiting RSN
      p_held <= block_clear || (block_set && !lock.rcv.rnr_blocked);
      p_stale <= !fresh;
    end
  end

  // Slide the acknowledged base over leading acknowledged PSNs
  always_ff @(posedge clk) begin
    if (p_fresh) p_ones <= trailing_ones(p_ack_bitmap);
  end

  // Issue the entry writes
  always_comb begin
    write_left = p_need & ~p_written;
  end
  assign write_pick = write_left & (~write_left + 1'b1);

  always_comb begin
    ttt_wdata     = '0;
    ttt_wdata.dyn = p_dyn;
    ttt_mask      = '0;
    if (locked_read) ttt_idx = slots[read_ptr[PTR_W-1:0]].ttt_idx;
    else ttt_idx = front.ttt_idx;
    for (int w = 0; w < WRITES; w++) begin
      if (write_pick[w]) begin
        ttt_idx             = p_write[w].idx;
        ttt_mask            = p_write[w].mask;
        ttt_wdata.nack_next = p_write[w].link;
        ttt_wdata.nack_prev = p_write[w].link;
        ttt_wdata.work_next = p_write[w].link;
        ttt_wdata.list_next = p_write[w].link;
        ttt_wdata.list_prev = p_write[w].link;
      end
    end
  end

  // Share the port: writes, then reads under lock, then early reads
  assign entry_write = p_busy && write_left != '0;
  assign locked_read = !entry_write && reread_want;
  assign early_read = !entry_write && !reread_want && front_valid && front_in_range && early_room;
  assign ttt_valid = entry_write || reread_want || (front_valid && front_in_range && early_room);
  assign ttt_write = entry_write;
  assign port_take = ttt_valid && ttt_ready;

  // Release with the new segments
  assign rel_valid = p_busy && !p_fresh && write_left == '0;
  assign rel_conn = p_lock.conn;
  assign rel_mask = p_mask;
  assign finish = rel_valid && rel_ready;

  always_comb begin
    rel_txn                   = p_lock.txn;
    rel_txn.ttt_list          = p_ttt_list;
    rel_txn.ttt_count         = p_ttt_count;
    rel_txn.pull_data_q       = p_pull_data_q;
    rel_txn.target_rnr_q      = p_target_rnr_q;
    rel_rcv                   = p_lock.rcv;
    rel_rcv.ack_owed          = p_ack_owed;
    rel_rcv.nack              = p_nack;
    rel_rcv.nack_cursor       = p_nack_cursor;
    rel_rcv.nack_cursor_valid = p_nack_cursor_valid;
    rel_rcv.rnr_blocked       = p_rnr_blocked;
    rel_rcv.rnr_blocked_rsn   = p_rnr_blocked_rsn;
    rel_rwin                  = p_lock.rwin;
    rel_rwin.ack_base         = p_ack_base + PSN_W'(p_ones);
    rel_rwin.ack_bitmap       = p_ack_bitmap >> p_ones;
  end

  // Push the follow-on work after the release
  assign wake_valid = finish && p_wake;
  assign wake_data.conn = p_lock.conn;
  assign wake_data.ack = p_wake_ack;
  assign arm_valid = finish && p_arm;
  assign arm_data.order = '0;
  assign arm_data.id = {p_lock.conn, TK_RNR};
  assign arm_data.cancel = 1'b0;
  assign arm_data.deadline = p_arm_now ? now : deadline_of(p_dyn.due, now);
  assign free_valid = finish && p_free;
  assign free_data = slots[p_slot].ttt_idx;
  assign held_valid = finish && p_held;
  assign held_conn = p_lock.conn;
  assign stale            = early_drop || (flight_2.valid && flight_2.early && !early_fresh) ||
                            (finish && p_stale);

  // Advance the slot pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ptr   <= '0;
      grant_ptr  <= '0;
      read_ptr   <= '0;
      decide_ptr <= '0;
      head_ptr   <= '0;
    end else begin
      if (acquire) tail_ptr <= tail_ptr + 1'b1;
      if (gnt_valid) grant_ptr <= grant_ptr + 1'b1;
      if (locked_read && port_take) read_ptr <= read_ptr + 1'b1;
      if (load) decide_ptr <= decide_ptr + 1'b1;
      if (finish) head_ptr <= head_ptr + 1'b1;
    end
  end

  // Reserve at acquire, return on pop or when unused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_credits <= FULL_CREDITS;
      arm_credits  <= FULL_CREDITS;
      free_credits <= FULL_CREDITS;
      held_credits <= FULL_CREDITS;
    end else begin
      wake_credits <= wake_credits - CREDIT_W'(acquire) + CREDIT_W'(wake_popped) +
          CREDIT_W'(finish && !p_wake);
      arm_credits <= arm_credits - CREDIT_W'(acquire) + CREDIT_W'(arm_popped) +
          CREDIT_W'(finish && !p_arm);
      free_credits <= free_credits - CREDIT_W'(acquire) + CREDIT_W'(free_popped) +
          CREDIT_W'(finish && !p_free);
      held_credits <= held_credits - CREDIT_W'(acquire) + CREDIT_W'(held_popped) +
          CREDIT_W'(finish && !p_held);
    end
  end

  // Segment that only the reclaim walk changes
  logic unused_segment;

  assign unused_segment = ^gnt_ctx.snd;

  // Links this engine writes but never follows, and lock fields read at the decision only
  logic unused_fields;

  assign unused_fields = ^{lock.conn, p_lock.ordered, e.nack_next, e.nack_prev, e.work_next};

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_slots_power_of_two :
  assert property (@(posedge clk) SLOTS == (1 << PTR_W));

  a_acquire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_conn
  ));

  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ttt_valid && ttt_write && !ttt_ready |=> ttt_valid && ttt_write && $stable(
      ttt_idx
  ) && $stable(
      ttt_mask
  ) && $stable(
      ttt_wdata
  ));

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> grant_ptr != tail_ptr && gnt_conn == slots[grant_ptr[PTR_W-1:0]].conn);

  a_pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (tail_ptr - head_ptr) <= ptr_t'(SLOTS) && (grant_ptr - head_ptr) <= (tail_ptr - head_ptr) &&
      (read_ptr - head_ptr) <= (grant_ptr - head_ptr) &&
      (decide_ptr - head_ptr) <= (read_ptr - head_ptr));

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flight_2.valid |-> ttt_rsp_valid);

  a_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) early_push |-> waiting_ready);

  a_answer_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load |-> !(acquire && tail_ptr[PTR_W-1:0] == decide_ptr[PTR_W-1:0]) &&
      !$past(
      acquire && tail_ptr[PTR_W-1:0] == decide_next
  ));

  a_lock_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load |-> !(gnt_valid && grant_ptr[PTR_W-1:0] == decide_ptr[PTR_W-1:0]) &&
      !$past(
      gnt_valid && grant_ptr[PTR_W-1:0] == decide_next
  ));

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flight_2.valid && !flight_2.early |-> data_ready);

  a_one_lock_per_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      finish |-> p_busy && !p_fresh);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wake_credits <= FULL_CREDITS && arm_credits <= FULL_CREDITS &&
      free_credits <= FULL_CREDITS && held_credits <= FULL_CREDITS);
`endif

endmodule
