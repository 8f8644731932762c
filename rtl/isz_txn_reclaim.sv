// Teardown and reclaim walks

module isz_txn_reclaim #(
    parameter type cpl_t = isz_pkg::ulp_cpl_t,
    parameter int OUTPUT_CREDITS = 8,
    parameter int ARM_CREDITS = 8,
    parameter int WALK_STEPS = 8,
    parameter int REQUEUE_DEPTH = 4,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1),
    localparam int ARM_CREDIT_W = $clog2(ARM_CREDITS + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    input  isz_pkg::time_t                                   now,
    input  isz_pkg::params_t                                 params,
    // Walk requests
    input  logic                                             teardown_valid,
    output logic                                             teardown_ready,
    input  isz_pkg::conn_t                                   teardown_conn,
    input  logic                                             reclaim_valid,
    output logic                                             reclaim_ready,
    input  isz_pkg::conn_t                                   reclaim_conn,
    input  logic                                             fire_valid,
    output logic                                             fire_ready,
    input  isz_pkg::conn_t                                   fire_conn,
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
    output isz_pkg::ctx_ctl_t                                rel_ctl,
    output isz_pkg::ctx_snd_t                                rel_snd,
    output isz_pkg::ctx_rcv_t                                rel_rcv,
    output isz_pkg::ctx_txn_t                                rel_txn,
    // ITT reads
    output logic                                             itt_valid,
    input  logic                                             itt_ready,
    output isz_pkg::pidx_t                                   itt_idx,
    input  logic                                             itt_rsp_valid,
    input  isz_pkg::itt_t                                    itt_rsp_rdata,
    // TTT access
    output logic                                             ttt_valid,
    input  logic                                             ttt_ready,
    output logic                                             ttt_write,
    output isz_pkg::pidx_t                                   ttt_idx,
    output logic                   [isz_pkg::TTT_GROUPS-1:0] ttt_mask,
    output isz_pkg::ttt_t                                    ttt_wdata,
    input  logic                                             ttt_rsp_valid,
    input  isz_pkg::ttt_t                                    ttt_rsp_rdata,
    // Descriptor reads
    output logic                                             desc_valid,
    input  logic                                             desc_ready,
    output isz_pkg::pidx_t                                   desc_idx,
    input  logic                                             desc_rsp_valid,
    input  isz_pkg::desc_t                                   desc_rsp_rdata,
    // Output queues
    output logic                                             cpl_valid,
    output cpl_t                                             cpl_data,
    input  logic                                             cpl_popped,
    output logic                                             itt_free_valid,
    output logic                   [      isz_pkg::POOL_W:0] itt_free_data,
    input  logic                                             itt_free_popped,
    output logic                                             ttt_free_valid,
    output isz_pkg::pidx_t                                   ttt_free_data,
    input  logic                                             ttt_free_popped,
    output logic                                             desc_free_valid,
    output isz_pkg::pidx_t                                   desc_free_data,
    input  logic                                             desc_free_popped,
    output logic                                             arm_valid,
    output isz_pkg::arm_t                                    arm_data,
    input  logic                                             arm_popped,
    // Error queue and stale fires
    output logic                                             errq_valid,
    output isz_pkg::errq_entry_t                             errq,
    output logic                                             stale
);

  import isz_pkg::*;

  localparam int STEP_W = $clog2(WALK_STEPS + 1);
  localparam int QUEUE_LEVEL_W = $clog2(REQUEUE_DEPTH + 1);
  localparam int TIMERS = 4;
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);
  localparam logic [ARM_CREDIT_W-1:0] FULL_ARM_CREDITS = ARM_CREDIT_W'(ARM_CREDITS);
  localparam logic [ARM_CREDIT_W-1:0] ARM_NEED = ARM_CREDIT_W'(TIMERS);

  typedef enum logic [1:0] {
    JOB_CHECK    = 2'd0,
    JOB_START    = 2'd1,
    JOB_TEARDOWN = 2'd2,
    JOB_RECLAIM  = 2'd3
  } job_kind_e;

  typedef struct packed {
    conn_t     conn;
    job_kind_e kind;
  } job_t;

  typedef enum logic [1:0] {
    LIST_ITT  = 2'd0,
    LIST_TTT  = 2'd1,
    LIST_SEND = 2'd2,
    LIST_RETX = 2'd3
  } list_e;

  typedef enum logic [3:0] {
    W_IDLE     = 4'd0,
    W_ACQUIRE  = 4'd1,
    W_GRANT    = 4'd2,
    W_READ     = 4'd3,
    W_WAIT     = 4'd4,
    W_AGE      = 4'd5,
    W_LEFT     = 4'd6,
    W_PICK     = 4'd7,
    W_DEADLINE = 4'd8,
    W_ARM      = 4'd9,
    W_PHASE    = 4'd10,
    W_CLEAR    = 4'd11,
    W_STEP     = 4'd12,
    W_CANCEL   = 4'd13,
    W_RELEASE  = 4'd14
  } walk_state_e;

  walk_state_e state;

  // Request queues
  logic [1:0] unused_fire_level;
  logic [1:0] unused_teardown_level;
  logic [1:0] unused_reclaim_level;
  logic fire_queued;
  logic teardown_queued;
  logic reclaim_queued;
  conn_t fire_queued_conn;
  conn_t teardown_queued_conn;
  conn_t reclaim_queued_conn;
  logic fire_in_ready;
  logic teardown_in_ready;
  logic reclaim_in_ready;
  logic requeue_valid;
  job_t requeue_job;
  logic requeue_push;
  job_t requeue_in;
  logic requeue_ready;
  logic [QUEUE_LEVEL_W-1:0] requeue_level;
  logic [3:0] source_req;
  logic [3:0] source_pick;
  logic start;

  assign fire_ready     = fire_in_ready && init_done;
  assign teardown_ready = teardown_in_ready && init_done;
  assign reclaim_ready  = reclaim_in_ready && init_done;

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(2)
  ) u_fires (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire_valid && init_done),
      .s_ready(fire_in_ready),
      .s_data (fire_conn),
      .m_valid(fire_queued),
      .m_ready(start && source_pick[1]),
      .m_data (fire_queued_conn),
      .level  (unused_fire_level)
  );

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(2)
  ) u_reclaims (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(reclaim_valid && init_done),
      .s_ready(reclaim_in_ready),
      .s_data (reclaim_conn),
      .m_valid(reclaim_queued),
      .m_ready(start && source_pick[2]),
      .m_data (reclaim_queued_conn),
      .level  (unused_reclaim_level)
  );

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(2)
  ) u_teardowns (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(teardown_valid && init_done),
      .s_ready(teardown_in_ready),
      .s_data (teardown_conn),
      .m_valid(teardown_queued),
      .m_ready(start && source_pick[3]),
      .m_data (teardown_queued_conn),
      .level  (unused_teardown_level)
  );

  // A walk that stops at its step limit comes back through this queue. A new job is taken only
  // while the queue has room, because any job may turn into a walk.
  isz_fifo #(
      .T    (job_t),
      .DEPTH(REQUEUE_DEPTH)
  ) u_requeue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(requeue_push),
      .s_ready(requeue_ready),
      .s_data (requeue_in),
      .m_valid(requeue_valid),
      .m_ready(start && source_pick[0]),
      .m_data (requeue_job),
      .level  (requeue_level)
  );

  // Output credits and the step budget
  logic [    CREDIT_W-1:0] cpl_credits;
  logic [    CREDIT_W-1:0] itt_free_credits;
  logic [    CREDIT_W-1:0] ttt_free_credits;
  logic [    CREDIT_W-1:0] desc_free_credits;
  logic [ARM_CREDIT_W-1:0] arm_credits;
  logic [      STEP_W-1:0] budget_next;
  logic                    room;

  always_comb begin
    budget_next = STEP_W'(WALK_STEPS);
    if (32'(cpl_credits) < 32'(budget_next)) budget_next = STEP_W'(cpl_credits);
    if (32'(itt_free_credits) < 32'(budget_next)) budget_next = STEP_W'(itt_free_credits);
    if (32'(ttt_free_credits) < 32'(budget_next)) budget_next = STEP_W'(ttt_free_credits);
    if (32'(desc_free_credits) < 32'(budget_next)) budget_next = STEP_W'(desc_free_credits);
  end

  // Take jobs in turn from the re-queue, fires, reclaim requests and teardowns
  assign room = 32'(requeue_level) < REQUEUE_DEPTH;
  assign source_req = {
    teardown_queued && room, reclaim_queued && room, fire_queued && room, requeue_valid
  };
  assign start = state == W_IDLE && init_done && source_req != '0 && budget_next != '0 &&
                 arm_credits >= ARM_NEED;

  isz_rr_arb #(
      .N(4)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (source_req),
      .gnt    (source_pick),
      .advance(start)
  );

  job_t next_job;

  always_comb begin
    next_job = '0;
    if (source_pick[0]) next_job = requeue_job;
    if (source_pick[1]) next_job = '{conn: fire_queued_conn, kind: JOB_CHECK};
    if (source_pick[2]) next_job = '{conn: reclaim_queued_conn, kind: JOB_START};
    if (source_pick[3]) next_job = '{conn: teardown_queued_conn, kind: JOB_TEARDOWN};
  end

  // Job registers
  job_t                  job;
  logic                  reclaim;
  logic                  changed;
  logic                  found_stale;
  logic                  more;
  ctx_ctl_t              ctl;
  ctx_snd_t              snd;
  ctx_rcv_t              rcv;
  ctx_txn_t              txn;
  logic     [STEP_W-1:0] budget;
  logic     [STEP_W-1:0] steps;
  logic     [STEP_W-1:0] cpl_used;
  logic     [STEP_W-1:0] itt_used;
  logic     [STEP_W-1:0] ttt_used;
  logic     [STEP_W-1:0] desc_used;
  logic     [       2:0] arm_used;
  logic     [       1:0] cancel_kind;
  list_e                 list;
  logic     [       1:0] flight;
  itt_t                  itt_entry;
  logic                  itt_reported;
  ttt_t                  ttt_entry;
  desc_t                 desc_entry;

  // Reclaim timer check
  logic                  checking;
  logic                  have_itt;
  logic                  have_ttt;
  t1_t                   itt_start;
  t1_t                   ttt_start;
  t1_t                   itt_age;
  t1_t                   ttt_age;
  t1_t                   itt_left;
  t1_t                   ttt_left;
  logic                  itt_expired;
  logic                  ttt_expired;
  t1_t                   left;
  time_t                 check_now;
  logic     [  T1_W-1:0] check_high_next;
  logic     [    T1_W:0] deadline_sum;

  // First list with entries left, in walk order
  logic                  lists_left;
  list_e                 list_next;

  always_comb begin
    lists_left = 1'b1;
    list_next  = LIST_ITT;
    if (txn.itt_list.valid) list_next = LIST_ITT;
    else if (txn.ttt_list.valid) list_next = LIST_TTT;
    else if (snd.send_order.valid) list_next = LIST_SEND;
    else if (snd.retx.valid) list_next = LIST_RETX;
    else lists_left = 1'b0;
  end

  // Head of the list being read
  pidx_t head;

  always_comb begin
    case (list)
      LIST_ITT:  head = txn.itt_list.head;
      LIST_TTT:  head = txn.ttt_list.head;
      LIST_SEND: head = snd.send_order.head;
      default:   head = snd.retx.head;
    endcase
  end

  // Pool ports
  logic read_taken;

  assign itt_valid = state == W_READ && list == LIST_ITT;
  assign itt_idx = head;
  assign desc_valid = state == W_READ && (list == LIST_SEND || list == LIST_RETX);
  assign desc_idx = head;
  assign ttt_valid = (state == W_READ && list == LIST_TTT) || state == W_CLEAR;
  assign ttt_write = state == W_CLEAR;
  assign ttt_idx = head;
  assign read_taken = (itt_valid && itt_ready) || (desc_valid && desc_ready) ||
                      (ttt_valid && !ttt_write && ttt_ready);

  // Write a freed TTT entry as FREE, so a late answer finds it free
  always_comb begin
    ttt_mask            = '0;
    ttt_mask[TTT_G_DYN] = 1'b1;
    ttt_wdata           = '0;
    ttt_wdata.dyn.state = TTT_FREE;
  end

  // Start a reclaim, bump the generation and report it
  logic begin_reclaim;
  logic check_expired;
  logic last_cancel;

  // A reclaim request comes from loss recovery, which has already set RECLAIMING to stop
  // traffic. A teardown is refused in that state, so this request is the connection's only walk.
  logic start_open;

  assign start_open = gnt_ctx.ctl.state == CONN_ACTIVE || gnt_ctx.ctl.state == CONN_RECLAIMING;
  assign check_expired = itt_expired || ttt_expired;
  assign begin_reclaim = (state == W_GRANT && gnt_valid && job.kind == JOB_START && start_open) ||
                         (state == W_PICK && check_expired);
  assign last_cancel = state == W_CANCEL && cancel_kind == 2'(TIMERS - 1);

  // Bump the generation seen at the grant
  gen_t gen_now;

  assign gen_now = state == W_GRANT ? gnt_ctx.ctl.gen : ctl.gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= W_IDLE;
      flight <= '0;
    end else begin
      flight <= {flight[0], read_taken};

      case (state)
        W_IDLE:     if (start) state <= W_ACQUIRE;
        W_ACQUIRE:  if (acq_ready) state <= W_GRANT;
        W_GRANT: begin
          if (gnt_valid) begin
            case (job.kind)
              JOB_CHECK: begin
                if (gnt_ctx.ctl.state != CONN_ACTIVE ||
                    (!gnt_ctx.txn.itt_list.valid && !gnt_ctx.txn.ttt_list.valid))
                  state <= W_RELEASE;
                else state <= W_READ;
              end
              JOB_START: state <= start_open ? W_PHASE : W_RELEASE;
              default:   state <= gnt_ctx.ctl.state == CONN_RECLAIMING ? W_PHASE : W_RELEASE;
            endcase
          end
        end
        W_READ:     if (read_taken) state <= W_WAIT;
        W_WAIT: begin
          if (flight[1]) begin
            if (checking) state <= list == LIST_ITT && txn.ttt_list.valid ? W_READ : W_AGE;
            else if (list == LIST_TTT) state <= W_CLEAR;
            else state <= W_STEP;
          end
        end
        W_AGE:      state <= W_LEFT;
        W_LEFT:     state <= W_PICK;
        W_PICK:     state <= check_expired ? W_PHASE : W_DEADLINE;
        W_DEADLINE: state <= W_ARM;
        W_ARM:      state <= W_RELEASE;
        W_PHASE: begin
          if (!lists_left) state <= W_CANCEL;
          else if (steps == budget) state <= W_RELEASE;
          else state <= W_READ;
        end
        W_CLEAR:    if (ttt_ready) state <= W_STEP;
        W_STEP:     state <= W_PHASE;
        W_CANCEL:   if (last_cancel) state <= W_RELEASE;
        W_RELEASE:  if (rel_ready) state <= W_IDLE;
        default:    state <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job       <= next_job;
      reclaim   <= next_job.kind == JOB_RECLAIM;
      budget    <= budget_next;
      steps     <= '0;
      cpl_used  <= '0;
      itt_used  <= '0;
      ttt_used  <= '0;
      desc_used <= '0;
      arm_used  <= '0;
    end

    if (state == W_GRANT && gnt_valid) begin
      ctl <= gnt_ctx.ctl;
      snd <= gnt_ctx.snd;
      rcv <= gnt_ctx.rcv;
      txn <= gnt_ctx.txn;
      changed <= 1'b0;
      more <= 1'b0;
      cancel_kind <= '0;
      checking <= job.kind == JOB_CHECK;
      have_itt <= 1'b0;
      have_ttt <= 1'b0;
      found_stale <= job.kind == JOB_CHECK && (gnt_ctx.ctl.state != CONN_ACTIVE ||
          (!gnt_ctx.txn.itt_list.valid && !gnt_ctx.txn.ttt_list.valid));
      list <= gnt_ctx.txn.itt_list.valid ? LIST_ITT : LIST_TTT;
    end

    if (begin_reclaim) begin
      reclaim   <= 1'b1;
      changed   <= 1'b1;
      checking  <= 1'b0;
      ctl.state <= CONN_RECLAIMING;
      ctl.gen   <= gen_now + 1'b1;
    end

    // Keep the head entry
    if (state == W_WAIT && flight[1]) begin
      itt_entry  <= itt_rsp_rdata;
      ttt_entry  <= ttt_rsp_rdata;
      desc_entry <= desc_rsp_rdata;
      if (checking && list == LIST_ITT) begin
        have_itt  <= 1'b1;
        itt_start <= itt_rsp_rdata.st.start_time;
        list      <= LIST_TTT;
      end
      if (checking && list == LIST_TTT) begin
        have_ttt  <= 1'b1;
        ttt_start <= ttt_rsp_rdata.st.start_time;
      end
    end

    // Age the heads, then find the one due first
    if (state == W_AGE) begin
      check_now       <= now;
      check_high_next <= now[TIME_W-1:T1_W] + 1'b1;
      itt_age         <= now[T1_W-1:0] - itt_start;
      ttt_age         <= now[T1_W-1:0] - ttt_start;
    end
    if (state == W_LEFT) begin
      itt_expired <= have_itt && itt_age >= params.reclaim_timeout_ns;
      ttt_expired <= have_ttt && ttt_age >= params.reclaim_timeout_ns;
      itt_left    <= params.reclaim_timeout_ns - itt_age;
      ttt_left    <= params.reclaim_timeout_ns - ttt_age;
    end
    if (state == W_PICK)
      left <= have_itt && (!have_ttt || itt_left < ttt_left) ? itt_left : ttt_left;
    if (state == W_DEADLINE) deadline_sum <= {1'b0, check_now[T1_W-1:0]} + {1'b0, left};

    // Choose the list for the next step
    if (state == W_PHASE) begin
      changed <= 1'b1;
      list    <= list_next;
      more    <= lists_left;
    end

    // Take the head off its list
    if (state == W_STEP) begin
      steps <= steps + 1'b1;
      case (list)
        LIST_ITT: begin
          itt_used           <= itt_used + 1'b1;
          cpl_used           <= cpl_used + STEP_W'(!itt_reported);
          txn.itt_count      <= txn.itt_count - 1'b1;
          txn.itt_list.head  <= itt_entry.rsn_next;
          txn.itt_list.valid <= txn.itt_list.head != txn.itt_list.tail;
        end
        LIST_TTT: begin
          ttt_used           <= ttt_used + 1'b1;
          txn.ttt_count      <= txn.ttt_count - 1'b1;
          txn.ttt_list.head  <= ttt_entry.list_next;
          txn.ttt_list.valid <= txn.ttt_list.head != txn.ttt_list.tail;
        end
        LIST_SEND: begin
          desc_used            <= desc_used + 1'b1;
          snd.send_order.head  <= desc_entry.next;
          snd.send_order.valid <= snd.send_order.head != snd.send_order.tail;
        end
        default: begin
          desc_used      <= desc_used + 1'b1;
          snd.retx.head  <= desc_entry.next;
          snd.retx.valid <= snd.retx.head != snd.retx.tail;
        end
      endcase
    end

    // Cancel the four timers, then leave the connection empty
    if (state == W_CANCEL) begin
      cancel_kind <= cancel_kind + 1'b1;
      arm_used    <= arm_used + 1'b1;
    end
    if (state == W_ARM) arm_used <= arm_used + 1'b1;
    if (last_cancel) begin
      more                  <= 1'b0;
      ctl.state             <= reclaim ? CONN_ERROR : CONN_IDLE;
      snd.send_order        <= '0;
      snd.retx              <= '0;
      snd.tx_blocked        <= 1'b0;
      snd.retx_timer_armed  <= 1'b0;
      snd.query_pending     <= 1'b0;
      snd.probe_pending     <= 1'b0;
      snd.scan_valid        <= 1'b0;
      snd.receipt_walks     <= '0;
      snd.ended_hold        <= 1'b0;
      rcv.unacked           <= '0;
      rcv.ack_owed          <= 1'b0;
      rcv.ack_timer_armed   <= 1'b0;
      rcv.held              <= '0;
      rcv.nack              <= '0;
      rcv.nack_cursor       <= '0;
      rcv.nack_cursor_valid <= 1'b0;
      rcv.none_pending_owed <= 1'b0;
      rcv.head_nack_owed    <= 1'b0;
      rcv.oow_owed          <= 1'b0;
      rcv.order_wait_owed   <= 1'b0;
      rcv.rnr_blocked       <= 1'b0;
      rcv.retry_valid       <= 1'b0;
      txn.itt_list          <= '0;
      txn.push_q            <= '0;
      txn.pull_q            <= '0;
      txn.rnr_q             <= '0;
      txn.rnr_tail_resync   <= 1'b0;
      txn.ttt_list          <= '0;
      txn.pull_data_q       <= '0;
      txn.target_rnr_q      <= '0;
      txn.itt_count         <= '0;
      txn.ttt_count         <= '0;
    end
  end

  // Context lock
  assign acq_valid = state == W_ACQUIRE;
  assign acq_conn = job.conn;
  assign rel_valid = state == W_RELEASE;
  assign rel_conn = job.conn;
  assign rel_mask  = changed ? seg_mask_t'((1 << SEG_CTL) | (1 << SEG_SND) | (1 << SEG_RCV) |
                                           (1 << SEG_TXN)) : '0;
  assign rel_ctl = ctl;
  assign rel_snd = snd;
  assign rel_rcv = rcv;
  assign rel_txn = txn;

  logic finish;

  assign finish       = rel_valid && rel_ready;
  assign requeue_push = finish && more;
  assign requeue_in   = '{conn: job.conn, kind: reclaim ? JOB_RECLAIM : JOB_TEARDOWN};
  assign stale        = finish && found_stale;

  // Complete and free the head entry. A teardown keeps the status of an entry that was ended
  // before it and waits only for an earlier RSN.
  logic itt_ended;

  assign itt_reported = itt_entry.dyn.state inside {ITT_REPORTED, ITT_RESYNC_REPORTED};
  assign itt_ended = !reclaim && itt_entry.dyn.state inside {ITT_RESYNC_WAIT, ITT_COMPLETE};

  always_comb begin
    cpl_data        = '0;
    cpl_data.conn   = job.conn;
    cpl_data.op     = itt_entry.st.op;
    cpl_data.tag    = itt_entry.st.tag;
    cpl_data.rsn    = itt_entry.st.rsn;
    cpl_data.status = itt_ended ? itt_entry.dyn.status : reclaim ? ST_RECLAIMED : ST_TORN_DOWN;
    cpl_data.code   = itt_ended ? itt_entry.dyn.code : '0;
    cpl_data.length = itt_entry.st.length;
  end

  assign cpl_valid = state == W_STEP && list == LIST_ITT && !itt_reported;
  assign itt_free_valid = state == W_STEP && list == LIST_ITT;
  assign itt_free_data = {itt_entry.st.op == OP_PULL, txn.itt_list.head};
  assign ttt_free_valid = state == W_STEP && list == LIST_TTT;
  assign ttt_free_data = txn.ttt_list.head;
  assign desc_free_valid = state == W_STEP && (list == LIST_SEND || list == LIST_RETX);
  assign desc_free_data = list == LIST_SEND ? snd.send_order.head : snd.retx.head;

  // Re-arm for the head due first, or cancel a timer
  always_comb begin
    arm_data = '0;
    if (state == W_CANCEL) begin
      arm_data.id     = {job.conn, timer_kind_e'(cancel_kind)};
      arm_data.cancel = 1'b1;
    end else begin
      arm_data.id = {job.conn, TK_RECLAIM};
      arm_data.deadline = {
        deadline_sum[T1_W] ? check_high_next : check_now[TIME_W-1:T1_W], deadline_sum[T1_W-1:0]
      };
    end
  end

  assign arm_valid = state == W_ARM || state == W_CANCEL;

  always_comb begin
    errq       = '0;
    errq.code  = EQ_RECLAIMED;
    errq.conn  = job.conn;
    errq.stamp = now[T1_W-1:0];
  end

  assign errq_valid = begin_reclaim;

  // Reserve at the start, return on pop or when unused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_credits       <= FULL_CREDITS;
      itt_free_credits  <= FULL_CREDITS;
      ttt_free_credits  <= FULL_CREDITS;
      desc_free_credits <= FULL_CREDITS;
      arm_credits       <= FULL_ARM_CREDITS;
    end else begin
      cpl_credits <= cpl_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(cpl_popped) + (finish ? CREDIT_W'(budget - cpl_used) : '0);
      itt_free_credits <= itt_free_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(itt_free_popped) + (finish ? CREDIT_W'(budget - itt_used) : '0);
      ttt_free_credits <= ttt_free_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(ttt_free_popped) + (finish ? CREDIT_W'(budget - ttt_used) : '0);
      desc_free_credits <= desc_free_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(desc_free_popped) + (finish ? CREDIT_W'(budget - desc_used) : '0);
      arm_credits <= arm_credits - (start ? ARM_NEED : '0) + ARM_CREDIT_W'(arm_popped) +
          (finish ? ARM_NEED - ARM_CREDIT_W'(arm_used) : '0);
    end
  end

  // Parameters of other units
  logic unused_params;

  assign unused_params = ^{params.ack_count, params.ack_timeout_ns, params.reorder_window_ns, params.rto_min_ns,
                           params.probe_min_ns, params.retx_limit, params.lost_nack_timeout_ns,
                           params.desc_req_reserve, params.ttt_order_reserve,
                           params.itt_push_reserve};

  // Segment that only the answer engine changes
  logic unused_segment;

  assign unused_segment = ^gnt_ctx.rwin;

  // A walk follows one link of each entry, and its reads return at a fixed latency
  logic unused_fields;

  assign unused_fields = ^{gnt_conn, itt_rsp_valid, ttt_rsp_valid, desc_rsp_valid, itt_entry.q_next,
                           ttt_entry.st, ttt_entry.dyn, ttt_entry.nack_next, ttt_entry.nack_prev,
                           ttt_entry.work_next, ttt_entry.list_prev, desc_entry.st,
                           desc_entry.dyn};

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

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gnt_valid |-> state == W_GRANT && gnt_conn == job.conn);

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flight[1] |-> (list == LIST_ITT && itt_rsp_valid) || (list == LIST_TTT && ttt_rsp_valid) ||
      ((list == LIST_SEND || list == LIST_RETX) && desc_rsp_valid));

  a_requeue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      requeue_push |-> requeue_ready);

  a_writes_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_valid |-> flight == '0);

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state != W_IDLE |-> steps <= budget);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_credits <= FULL_CREDITS && itt_free_credits <= FULL_CREDITS &&
      ttt_free_credits <= FULL_CREDITS && desc_free_credits <= FULL_CREDITS &&
      arm_credits <= FULL_ARM_CREDITS);
`endif

endmodule
