// Transaction request engine

module isz_txn_request #(
    parameter type req_t = isz_pkg::ulp_req_t,
    parameter type cpl_t = isz_pkg::ulp_cpl_t,
    parameter int SLOTS = 4,
    parameter int OUTPUT_CREDITS = 4,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    input  isz_pkg::time_t                                   now,
    input  isz_pkg::params_t                                 params,
    // ULP requests
    input  logic                                             req_valid,
    output logic                                             req_ready,
    input  req_t                                             req,
    // ITT allocation
    input  logic                                             itt_alloc_valid,
    output logic                                             itt_alloc_ready,
    input  isz_pkg::pidx_t                                   itt_alloc_idx,
    input  logic                   [      isz_pkg::POOL_W:0] itt_level,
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
    output isz_pkg::ctx_txn_t                                rel_txn,
    // ITT writes
    output logic                                             itt_valid,
    input  logic                                             itt_ready,
    output isz_pkg::pidx_t                                   itt_idx,
    output logic                   [isz_pkg::ITT_GROUPS-1:0] itt_mask,
    output isz_pkg::itt_t                                    itt_wdata,
    // Output queues
    output logic                                             cpl_valid,
    output cpl_t                                             cpl_data,
    input  logic                                             cpl_popped,
    output logic                                             wake_valid,
    output isz_pkg::wake_t                                   wake_data,
    input  logic                                             wake_popped,
    output logic                                             arm_valid,
    output isz_pkg::arm_t                                    arm_data,
    input  logic                                             arm_popped,
    output logic                                             free_valid,
    output logic                   [      isz_pkg::POOL_W:0] free_data,
    input  logic                                             free_popped
);

  import isz_pkg::*;

  localparam int LEVEL_W = $clog2(SLOTS + 2);
  localparam int WRITES = 3;
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);

  typedef struct packed {
    req_t  req;
    pidx_t idx;
  } job_t;

  typedef struct packed {
    conn_t       conn;
    conn_state_e state;
    ctx_txn_t    txn;
  } lock_ctx_t;

  // Input register
  logic in_valid;
  logic in_ready;
  req_t in_req;
  logic skid_ready;

  assign req_ready = skid_ready && init_done;

  isz_skid #(
      .T(req_t)
  ) u_req_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_valid && init_done),
      .s_ready(skid_ready),
      .s_data (req),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data (in_req)
  );

  // Output credits
  logic [CREDIT_W-1:0] cpl_credits;
  logic [CREDIT_W-1:0] wake_credits;
  logic [CREDIT_W-1:0] free_credits;
  logic [CREDIT_W-1:0] arm_credits;
  logic                credits_ok;

  assign credits_ok = cpl_credits != '0 && wake_credits != '0 && free_credits != '0 &&
                      arm_credits != '0;

  // Accept a request with its ITT entry
  logic accept;
  logic pull_allowed;
  logic waiting_ready;

  assign pull_allowed = itt_level > params.itt_push_reserve;
  assign accept = in_valid && init_done && itt_alloc_valid && waiting_ready && credits_ok &&
                  (in_req.op == OP_PUSH || pull_allowed);
  assign in_ready = accept;
  assign itt_alloc_ready = accept;

  // Queue for the acquire, then for the grant
  logic                    waiting_valid;
  job_t                    waiting_job;
  logic                    pending_ready;
  logic                    pending_valid;
  job_t                    pending_job;
  logic      [LEVEL_W-1:0] pending_level;
  logic                    acquire;
  logic                    load;
  job_t                    accepted_job;
  logic      [        1:0] unused_waiting_level;
  lock_ctx_t               granted_in;

  assign accepted_job.req = in_req;
  assign accepted_job.idx = itt_alloc_idx;
  assign granted_in.conn  = gnt_conn;
  assign granted_in.state = gnt_ctx.ctl.state;
  assign granted_in.txn   = gnt_ctx.txn;

  isz_fifo #(
      .T    (job_t),
      .DEPTH(2)
  ) u_waiting (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(waiting_ready),
      .s_data (accepted_job),
      .m_valid(waiting_valid),
      .m_ready(acquire),
      .m_data (waiting_job),
      .level  (unused_waiting_level)
  );

  assign acq_valid = waiting_valid && pending_ready;
  assign acq_conn  = waiting_job.req.conn;
  assign acquire   = acq_valid && acq_ready;

  isz_fifo_ram #(
      .T             (job_t),
      .DEPTH         (SLOTS),
      .MACRO_MIN_BITS(256)
  ) u_pending (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(acquire),
      .s_ready(pending_ready),
      .s_data (waiting_job),
      .m_valid(pending_valid),
      .m_ready(load),
      .m_data (pending_job),
      .level  (pending_level)
  );

  // Write stage, then release stage, so the next request writes while this one releases
  logic                  busy;
  job_t                  job;
  t1_t                   start_time;
  logic     [    T1_W:0] reclaim_sum;
  logic     [  T1_W-1:0] reclaim_high;
  logic     [WRITES-1:0] written;
  logic     [WRITES-1:0] write_pick;
  logic     [WRITES-1:0] write_left;
  logic                  handoff;
  logic                  releasing;
  job_t                  release_job;
  logic                  release_active;
  logic                  release_arm;
  time_t                 release_deadline;
  ctx_txn_t              release_txn;
  logic                  finish;

  // Keep each granted view in a RAM until its request leaves the write stage, and read the
  // oldest one there. Every pending request and the one in the write stage can hold a grant.
  // The write stage starts no earlier than the second cycle after the grant's write, when the
  // RAM returns the new word.
  localparam int GRANTS = 2 * SLOTS;
  localparam int GRANT_PTR_W = $clog2(GRANTS);

  logic      [GRANT_PTR_W-1:0] grant_write_ptr;
  logic      [GRANT_PTR_W-1:0] grant_read_ptr;
  logic      [GRANT_PTR_W-1:0] grant_read_next;
  logic      [    LEVEL_W-1:0] granted;
  lock_ctx_t                   lock;

  assign handoff = busy && write_left == '0 && (!releasing || finish);
  assign load = pending_valid && (!busy || handoff) && granted > LEVEL_W'(busy);
  assign grant_read_next = grant_read_ptr + GRANT_PTR_W'(handoff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_write_ptr <= '0;
      grant_read_ptr  <= '0;
      granted         <= '0;
    end else begin
      if (gnt_valid) grant_write_ptr <= grant_write_ptr + 1'b1;
      grant_read_ptr <= grant_read_next;
      granted        <= granted + LEVEL_W'(gnt_valid) - LEVEL_W'(handoff);
    end
  end

  isz_ram_1r1w #(
      .DEPTH         (GRANTS),
      .WIDTH         ($bits(lock_ctx_t)),
      .MACRO_MIN_BITS(256)
  ) u_granted (
      .clk  (clk),
      .re   (1'b1),
      .raddr(grant_read_next),
      .rdata(lock),
      .we   (gnt_valid),
      .waddr(grant_write_ptr),
      .wdata(granted_in)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      written   <= '0;
      releasing <= 1'b0;
    end else begin
      if (load) begin
        busy    <= 1'b1;
        written <= '0;
      end else if (handoff) begin
        busy <= 1'b0;
      end else if (itt_valid && itt_ready) begin
        written <= written | write_pick;
      end
      if (handoff) releasing <= 1'b1;
      else if (finish) releasing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      job          <= pending_job;
      start_time   <= now[T1_W-1:0];
      reclaim_sum  <= {1'b0, now[T1_W-1:0]} + {1'b0, params.reclaim_timeout_ns};
      reclaim_high <= now[TIME_W-1:T1_W];
    end
  end

  // Plan the list appends
  logic                  active;
  list_t                 queue;
  logic                  share_tail;
  logic     [WRITES-1:0] write_need;
  itt_t                  entry;
  ctx_txn_t              txn_next;

  assign active = lock.state == CONN_ACTIVE;
  assign queue = job.req.op == OP_PUSH ? lock.txn.push_q : lock.txn.pull_q;
  assign share_tail = lock.txn.itt_list.valid && queue.valid &&
                      queue.tail == lock.txn.itt_list.tail;

  always_comb begin
    write_need = '0;
    if (active) begin
      write_need[0] = 1'b1;
      write_need[1] = lock.txn.itt_list.valid;
      write_need[2] = queue.valid && !share_tail;
    end
  end

  assign write_left = write_need & ~written;
  assign write_pick = write_left & (~write_left + 1'b1);

  // Build the new entry
  always_comb begin
    entry               = '0;
    entry.st.conn       = job.req.conn;
    entry.st.rsn        = lock.txn.next_rsn;
    entry.st.tag        = job.req.tag;
    entry.st.op         = job.req.op;
    entry.st.length     = job.req.length;
    entry.st.handle     = job.req.handle;
    entry.st.start_time = start_time;
    entry.dyn.state     = ITT_QUEUED;
    entry.dyn.status    = ST_SUCCESS;
  end

  // Issue the writes in order
  always_comb begin
    itt_valid = busy && write_left != '0;
    itt_idx   = job.idx;
    itt_mask  = '0;
    itt_wdata = entry;
    if (write_pick[0]) begin
      itt_mask = '1;
    end else if (write_pick[1]) begin
      itt_idx = lock.txn.itt_list.tail;
      itt_mask[ITT_G_RSN_NEXT] = 1'b1;
      itt_mask[ITT_G_Q_NEXT] = share_tail;
      itt_wdata.rsn_next = job.idx;
      itt_wdata.q_next = job.idx;
    end else begin
      itt_idx = queue.tail;
      itt_mask[ITT_G_Q_NEXT] = 1'b1;
      itt_wdata.q_next = job.idx;
    end
  end

  // Append to the ITT list and the push or pull queue
  always_comb begin
    txn_next = lock.txn;
    txn_next.next_rsn = lock.txn.next_rsn + 1'b1;
    txn_next.itt_count = lock.txn.itt_count + 1'b1;
    txn_next.itt_list.tail = job.idx;
    if (!lock.txn.itt_list.valid) begin
      txn_next.itt_list.head  = job.idx;
      txn_next.itt_list.valid = 1'b1;
    end
    if (job.req.op == OP_PUSH) begin
      txn_next.push_q.tail = job.idx;
      if (!queue.valid) begin
        txn_next.push_q.head  = job.idx;
        txn_next.push_q.valid = 1'b1;
      end
    end else begin
      txn_next.pull_q.tail = job.idx;
      if (!queue.valid) begin
        txn_next.pull_q.head  = job.idx;
        txn_next.pull_q.valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      release_job      <= job;
      release_active   <= active;
      release_txn      <= txn_next;
      // The first entry of an empty connection starts the reclaim timer
      release_arm      <= active && !lock.txn.itt_list.valid && !lock.txn.ttt_list.valid;
      release_deadline <= {reclaim_high + T1_W'(reclaim_sum[T1_W]), reclaim_sum[T1_W-1:0]};
    end
  end

  // Release once every write is accepted
  assign rel_valid         = releasing;
  assign rel_conn          = release_job.req.conn;
  assign rel_mask          = release_active ? seg_mask_t'(1 << SEG_TXN) : '0;
  assign rel_txn           = release_txn;
  assign finish            = rel_valid && rel_ready;

  // Wake the scheduler, or complete a request on an inactive connection
  assign wake_valid        = finish && release_active;
  assign wake_data.conn    = release_job.req.conn;
  assign wake_data.ack     = 1'b0;
  assign cpl_valid         = finish && !release_active;
  assign arm_valid         = finish && release_arm;
  assign arm_data.order    = '0;
  assign arm_data.id       = {release_job.req.conn, TK_RECLAIM};
  assign arm_data.cancel   = 1'b0;
  assign arm_data.deadline = release_deadline;
  assign free_valid        = finish && !release_active;
  assign free_data         = {release_job.req.op == OP_PULL, release_job.idx};

  always_comb begin
    cpl_data        = '0;
    cpl_data.conn   = release_job.req.conn;
    cpl_data.op     = release_job.req.op;
    cpl_data.tag    = release_job.req.tag;
    cpl_data.status = ST_NOT_ACTIVE;
    cpl_data.length = release_job.req.length;
  end

  // Reserve at accept, return on pop or when unused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_credits  <= FULL_CREDITS;
      wake_credits <= FULL_CREDITS;
      free_credits <= FULL_CREDITS;
      arm_credits  <= FULL_CREDITS;
    end else begin
      cpl_credits <= cpl_credits - CREDIT_W'(accept) + CREDIT_W'(cpl_popped) +
          CREDIT_W'(finish && release_active);
      wake_credits <= wake_credits - CREDIT_W'(accept) + CREDIT_W'(wake_popped) +
          CREDIT_W'(finish && !release_active);
      free_credits <= free_credits - CREDIT_W'(accept) + CREDIT_W'(free_popped) +
          CREDIT_W'(finish && release_active);
      arm_credits <= arm_credits - CREDIT_W'(accept) + CREDIT_W'(arm_popped) +
          CREDIT_W'(finish && !release_arm);
    end
  end

  // Parameters of other units
  logic unused_params;

  assign unused_params = ^{params.ack_count, params.ack_timeout_ns, params.reorder_window_ns, params.rto_min_ns,
                           params.probe_min_ns, params.retx_limit, params.lost_nack_timeout_ns,
                           params.desc_req_reserve, params.ttt_order_reserve};

  // Segments that only other engines change
  logic unused_segments;

  assign unused_segments = ^{gnt_ctx.rcv, gnt_ctx.rwin, gnt_ctx.snd};

  // The connection is checked by an assertion, the queue head is not moved by an append
  logic unused_fields;

  assign unused_fields = ^{lock.conn, queue.head};

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_acquire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_conn
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itt_valid && !itt_ready |=> itt_valid && $stable(
      itt_idx
  ) && $stable(
      itt_mask
  ) && $stable(
      itt_wdata
  ));

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> 32'(pending_level) + 32'(busy) > 32'(granted));

  a_slots_power_of_two :
  assert property (@(posedge clk) SLOTS == (1 << $clog2(SLOTS)));

  a_grant_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy |-> !$past(
      gnt_valid && grant_write_ptr == grant_read_next
  ));

  a_grant_matches_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy |-> lock.conn == job.req.conn);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_credits <= FULL_CREDITS && wake_credits <= FULL_CREDITS &&
      free_credits <= FULL_CREDITS && arm_credits <= FULL_CREDITS);

  a_alloc_taken_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itt_alloc_ready |-> itt_alloc_valid && in_valid);
`endif

endmodule
