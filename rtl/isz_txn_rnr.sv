// RNR timer engine

module isz_txn_rnr #(
    parameter type dlv_t = isz_pkg::ulp_dlv_t,
    parameter int OUTPUT_CREDITS = 2,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    input  isz_pkg::time_t                                   now,
    // Timer fires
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
    // Output queues
    output logic                                             dlv_valid,
    output dlv_t                                             dlv_data,
    input  logic                                             dlv_popped,
    output logic                                             wake_valid,
    output isz_pkg::wake_t                                   wake_data,
    input  logic                                             wake_popped,
    output logic                                             arm_valid,
    output isz_pkg::arm_t                                    arm_data,
    input  logic                                             arm_popped,
    output logic                                             free_valid,
    output isz_pkg::pidx_t                                   free_data,
    input  logic                                             free_popped,
    // Stale fires
    output logic                                             stale
);

  import isz_pkg::*;

  localparam int DELAY_NS_W = DELAY_W + 10;
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);

  typedef enum logic [3:0] {
    RNR_IDLE        = 4'd0,
    RNR_ACQUIRE     = 4'd1,
    RNR_GRANT       = 4'd2,
    RNR_OWN_READ    = 4'd3,
    RNR_OWN_WAIT    = 4'd4,
    RNR_TARGET_READ = 4'd5,
    RNR_TARGET_WAIT = 4'd6,
    RNR_DECIDE      = 4'd7,
    RNR_WRITE       = 4'd8,
    RNR_NEXT_READ   = 4'd9,
    RNR_NEXT_WAIT   = 4'd10,
    RNR_RELEASE     = 4'd11
  } rnr_state_e;

  function automatic time_t deadline_of(t1_t due, time_t at);
    if (t1_before_eq(due, at[T1_W-1:0])) return at;
    return {at[TIME_W-1:T1_W] + (TIME_W - T1_W)'(due < at[T1_W-1:0]), due};
  endfunction

  // Fire intake
  logic queued_valid;
  conn_t queued_conn;
  logic queue_ready;
  logic start;
  logic [1:0] unused_level;

  assign fire_ready = init_done && queue_ready;

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(2)
  ) u_fires (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire_valid && init_done),
      .s_ready(queue_ready),
      .s_data (fire_conn),
      .m_valid(queued_valid),
      .m_ready(start),
      .m_data (queued_conn),
      .level  (unused_level)
  );

  // Output credits
  logic [CREDIT_W-1:0] dlv_credits;
  logic [CREDIT_W-1:0] wake_credits;
  logic [CREDIT_W-1:0] arm_credits;
  logic [CREDIT_W-1:0] free_credits;

  rnr_state_e state;

  assign start = state == RNR_IDLE && queued_valid && dlv_credits != '0 &&
                 wake_credits != '0 && arm_credits != '0 && free_credits != '0;

  // Event registers
  conn_t                     conn;
  logic                      ordered;
  logic                      blocked;
  rsn_t                      blocked_rsn;
  ctx_txn_t                  txn;
  logic                      txn_changed;
  logic                      found_stale;
  logic                      wake_owed;
  logic                      dlv_owed;
  logic                      free_owed;
  logic                      candidate_valid;
  t1_t                       candidate_due;
  ttt_t                      entry;
  pidx_t                     entry_idx;
  logic     [DELAY_NS_W-1:0] delay_ns;
  pidx_t                     next_idx;
  logic                      next_read;
  logic     [           2:0] write_need;
  logic     [           2:0] write_done;
  logic     [           2:0] write_left;
  logic     [           2:0] write_pick;
  pidx_t                     link_idx;
  pidx_t                     link_target;
  ttt_dyn_t                  new_dyn;
  logic     [           1:0] flight;
  logic                      finish;

  // Decide on the target queue head
  logic                      now_due;
  logic                      eligible;
  logic                      closed;
  logic                      single;
  logic                      is_head;
  logic                      is_tail;
  t1_t                       now_low;

  assign now_low  = now[T1_W-1:0];
  assign now_due  = t1_before_eq(entry.dyn.due, now_low);
  // On an ordered connection only the blocker is redelivered. A block that was just cleared waits
  // for the held-list walk to find the next blocker.
  assign eligible = !ordered || (blocked && entry.st.rsn == blocked_rsn);
  assign single   = txn.target_rnr_q.head == txn.target_rnr_q.tail;

  // A pull closed by a resync while it waited is freed, never redelivered
  assign closed   = entry.dyn.state == TTT_CLOSED;
  assign is_head  = entry_idx == txn.ttt_list.head;
  assign is_tail  = entry_idx == txn.ttt_list.tail;

  t1_t postponed_due;

  assign postponed_due = now_low + T1_W'(delay_ns);

  // Redeliver or postpone writes the entry, a move to the tail also links it, and a free of a
  // middle entry relinks both TTT list neighbours
  logic [2:0] decide_need;

  always_comb begin
    if (!now_due) decide_need = 3'b000;
    else if (closed) decide_need = (is_head || is_tail) ? 3'b010 : 3'b111;
    else if (eligible || single) decide_need = 3'b010;
    else decide_need = 3'b011;
  end

  // Keep the earliest due time to re-arm for
  function automatic logic earlier(logic valid, t1_t current, t1_t offered);
    return !valid || !t1_before_eq(current, offered);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= RNR_IDLE;
      flight     <= '0;
      write_need <= '0;
      write_done <= '0;
    end else begin
      flight <= {flight[0], (itt_valid && itt_ready) || (ttt_valid && ttt_ready && !ttt_write)};
      if (ttt_valid && ttt_ready && ttt_write) write_done <= write_done | write_pick;

      case (state)
        RNR_IDLE:        if (start) state <= RNR_ACQUIRE;
        RNR_ACQUIRE:     if (acq_ready) state <= RNR_GRANT;
        RNR_GRANT: begin
          if (gnt_valid) begin
            write_need <= '0;
            if (gnt_ctx.ctl.state != CONN_ACTIVE ||
                (!gnt_ctx.txn.rnr_q.valid && !gnt_ctx.txn.target_rnr_q.valid))
              state <= RNR_RELEASE;
            else if (gnt_ctx.txn.rnr_q.valid) state <= RNR_OWN_READ;
            else state <= RNR_TARGET_READ;
          end
        end
        RNR_OWN_READ:    if (itt_ready) state <= RNR_OWN_WAIT;
        RNR_OWN_WAIT: begin
          if (flight[1]) state <= txn.target_rnr_q.valid ? RNR_TARGET_READ : RNR_RELEASE;
        end
        RNR_TARGET_READ: if (ttt_ready) state <= RNR_TARGET_WAIT;
        RNR_TARGET_WAIT: if (flight[1]) state <= RNR_DECIDE;
        RNR_DECIDE: begin
          write_done <= '0;
          write_need <= decide_need;
          state      <= now_due ? RNR_WRITE : RNR_RELEASE;
        end
        RNR_WRITE:       if (write_left == '0) state <= next_read ? RNR_NEXT_READ : RNR_RELEASE;
        RNR_NEXT_READ:   if (ttt_ready) state <= RNR_NEXT_WAIT;
        RNR_NEXT_WAIT:   if (flight[1]) state <= RNR_RELEASE;
        RNR_RELEASE:     if (rel_ready) state <= RNR_IDLE;
        default:         state <= RNR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) conn <= queued_conn;

    if (state == RNR_GRANT && gnt_valid) begin
      ordered <= gnt_ctx.ctl.ordered;
      blocked <= gnt_ctx.rcv.rnr_blocked;
      blocked_rsn <= gnt_ctx.rcv.rnr_blocked_rsn;
      txn <= gnt_ctx.txn;
      txn_changed <= 1'b0;
      found_stale     <= gnt_ctx.ctl.state != CONN_ACTIVE ||
          (!gnt_ctx.txn.rnr_q.valid && !gnt_ctx.txn.target_rnr_q.valid);
      wake_owed <= 1'b0;
      dlv_owed <= 1'b0;
      free_owed <= 1'b0;
      candidate_valid <= 1'b0;
      next_read <= 1'b0;
    end

    // Wake the scheduler for a due retry, or keep its due time
    if (state == RNR_OWN_WAIT && flight[1]) begin
      if (t1_before_eq(itt_rsp_rdata.dyn.due, now_low)) begin
        wake_owed <= 1'b1;
      end else begin
        candidate_valid <= 1'b1;
        candidate_due   <= itt_rsp_rdata.dyn.due;
      end
    end

    if (state == RNR_TARGET_WAIT && flight[1]) begin
      entry <= ttt_rsp_rdata;
      entry_idx <= txn.target_rnr_q.head;
      // Convert the RNR delay from microseconds
      delay_ns  <= (DELAY_NS_W'(ttt_rsp_rdata.dyn.delay) << 10) -
          (DELAY_NS_W'(ttt_rsp_rdata.dyn.delay) << 4) - (DELAY_NS_W'(ttt_rsp_rdata.dyn.delay) << 3);
    end

    if (state == RNR_DECIDE) begin
      new_dyn <= entry.dyn;
      if (!now_due) begin
        if (earlier(candidate_valid, candidate_due, entry.dyn.due)) begin
          candidate_valid <= 1'b1;
          candidate_due   <= entry.dyn.due;
        end
      end else if (closed) begin
        // Free the head, pop it and unlink it from the TTT list
        free_owed              <= 1'b1;
        txn_changed            <= 1'b1;
        new_dyn.state          <= TTT_FREE;
        link_idx               <= entry.list_prev;
        link_target            <= entry.list_next;
        next_read              <= !single;
        next_idx               <= entry.work_next;
        txn.target_rnr_q.head  <= entry.work_next;
        txn.target_rnr_q.valid <= !single;
        txn.ttt_count          <= txn.ttt_count - 1'b1;
        if (is_head && is_tail) txn.ttt_list.valid <= 1'b0;
        else if (is_head) txn.ttt_list.head <= entry.list_next;
        else if (is_tail) txn.ttt_list.tail <= entry.list_prev;
      end else if (eligible) begin
        // Redeliver the head and pop it
        dlv_owed               <= 1'b1;
        txn_changed            <= 1'b1;
        new_dyn.state          <= TTT_WITH_ULP;
        next_read              <= !single;
        next_idx               <= entry.work_next;
        txn.target_rnr_q.head  <= entry.work_next;
        txn.target_rnr_q.valid <= !single;
      end else if (single) begin
        // Push a blocked head back by its own delay
        new_dyn.due <= postponed_due;
      end else begin
        // Move a blocked head behind the others, so the blocked RSN can reach the head
        txn_changed           <= 1'b1;
        new_dyn.due           <= postponed_due;
        link_idx              <= txn.target_rnr_q.tail;
        link_target           <= entry_idx;
        next_read             <= 1'b1;
        next_idx              <= entry.work_next;
        txn.target_rnr_q.head <= entry.work_next;
        txn.target_rnr_q.tail <= entry_idx;
      end
    end

    // Arm for the postponed head as well
    if (state == RNR_WRITE && write_left == '0 && !dlv_owed && !free_owed) begin
      if (earlier(candidate_valid, candidate_due, new_dyn.due)) begin
        candidate_valid <= 1'b1;
        candidate_due   <= new_dyn.due;
      end
    end

    if (state == RNR_NEXT_WAIT && flight[1]) begin
      if (earlier(candidate_valid, candidate_due, ttt_rsp_rdata.dyn.due)) begin
        candidate_valid <= 1'b1;
        candidate_due   <= ttt_rsp_rdata.dyn.due;
      end
    end
  end

  // Pool ports
  assign itt_valid  = state == RNR_OWN_READ;
  assign itt_idx    = txn.rnr_q.head;
  assign write_left = write_need & ~write_done;
  assign write_pick = write_left & (~write_left + 1'b1);

  always_comb begin
    ttt_valid     = 1'b0;
    ttt_write     = 1'b0;
    ttt_idx       = txn.target_rnr_q.head;
    ttt_mask      = '0;
    ttt_wdata     = '0;
    ttt_wdata.dyn = new_dyn;
    case (state)
      RNR_TARGET_READ: ttt_valid = 1'b1;
      RNR_NEXT_READ: begin
        ttt_valid = 1'b1;
        ttt_idx   = next_idx;
      end
      RNR_WRITE: begin
        ttt_valid = write_left != '0;
        ttt_write = 1'b1;
        if (write_left[0] && free_owed) begin
          ttt_idx                   = link_idx;
          ttt_mask[TTT_G_LIST_NEXT] = 1'b1;
          ttt_wdata.list_next       = link_target;
        end else if (write_left[0]) begin
          ttt_idx                   = link_idx;
          ttt_mask[TTT_G_WORK_NEXT] = 1'b1;
          ttt_wdata.work_next       = link_target;
        end else if (write_left[1]) begin
          ttt_idx             = entry_idx;
          ttt_mask[TTT_G_DYN] = 1'b1;
        end else begin
          ttt_idx                   = entry.list_next;
          ttt_mask[TTT_G_LIST_PREV] = 1'b1;
          ttt_wdata.list_prev       = entry.list_prev;
        end
      end
      default:         ;
    endcase
  end

  // Release and push the follow-on work
  assign acq_valid = state == RNR_ACQUIRE;
  assign acq_conn  = conn;
  assign rel_valid = state == RNR_RELEASE;
  assign rel_conn  = conn;
  assign rel_mask  = txn_changed ? seg_mask_t'(1 << SEG_TXN) : '0;
  assign rel_txn   = txn;
  assign finish    = rel_valid && rel_ready;

  always_comb begin
    dlv_data         = '0;
    dlv_data.conn    = conn;
    dlv_data.op      = entry.st.op;
    dlv_data.rsn     = entry.st.rsn;
    dlv_data.psn     = entry.st.psn;
    dlv_data.length  = entry.st.length;
    dlv_data.handle  = entry.st.handle;
    dlv_data.ttt_idx = entry_idx;
    dlv_data.atag    = entry.st.atag;
    dlv_data.retry   = 1'b1;
  end

  assign dlv_valid         = finish && dlv_owed;
  assign wake_valid        = finish && wake_owed;
  assign wake_data.conn    = conn;
  assign wake_data.ack     = 1'b0;
  assign free_valid        = finish && free_owed;
  assign free_data         = entry_idx;
  assign arm_valid         = finish && candidate_valid;
  assign arm_data.order    = '0;
  assign arm_data.id       = {conn, TK_RNR};
  assign arm_data.cancel   = 1'b0;
  assign arm_data.deadline = deadline_of(candidate_due, now);
  assign stale             = finish && found_stale;

  // Reserve at start, return on pop or when unused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_credits  <= FULL_CREDITS;
      wake_credits <= FULL_CREDITS;
      arm_credits  <= FULL_CREDITS;
      free_credits <= FULL_CREDITS;
    end else begin
      dlv_credits <= dlv_credits - CREDIT_W'(start) + CREDIT_W'(dlv_popped) +
          CREDIT_W'(finish && !dlv_owed);
      wake_credits <= wake_credits - CREDIT_W'(start) + CREDIT_W'(wake_popped) +
          CREDIT_W'(finish && !wake_owed);
      arm_credits <= arm_credits - CREDIT_W'(start) + CREDIT_W'(arm_popped) +
          CREDIT_W'(finish && !candidate_valid);
      free_credits <= free_credits - CREDIT_W'(start) + CREDIT_W'(free_popped) +
          CREDIT_W'(finish && !free_owed);
    end
  end

  // Segments that only other engines change
  logic unused_segments;

  assign unused_segments = ^{gnt_ctx.rwin, gnt_ctx.snd};

  // The engine reads only the due time of an ITT entry and the work link of a TTT entry
  logic unused_fields;

  assign unused_fields = ^{itt_rsp_rdata.st, itt_rsp_rdata.q_next, itt_rsp_rdata.rsn_next,
                           entry.nack_next, entry.nack_prev};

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
      gnt_valid |-> state == RNR_GRANT && gnt_conn == conn);

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flight[1] |-> itt_rsp_valid || ttt_rsp_valid);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(itt_valid && ttt_valid));

  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ttt_valid && !ttt_ready |=> ttt_valid && $stable(
      ttt_idx
  ) && $stable(
      ttt_mask
  ) && $stable(
      ttt_wdata
  ));

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dlv_credits <= FULL_CREDITS && wake_credits <= FULL_CREDITS && arm_credits <= FULL_CREDITS &&
      free_credits <= FULL_CREDITS);
`endif

endmodule
