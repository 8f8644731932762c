// Held-list walk engine

module isz_txn_held #(
    parameter type dlv_t = isz_pkg::ulp_dlv_t,
    parameter int OUTPUT_CREDITS = 8,
    parameter int WALK_STEPS = 8,
    parameter int INNER_CREDITS = 4,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    // Walk requests from the receive side and from the answer engine
    input  logic                                             held_valid,
    output logic                                             held_ready,
    input  isz_pkg::conn_t                                   held_conn,
    input  logic                                             inner_valid,
    input  isz_pkg::conn_t                                   inner_conn,
    output logic                                             inner_popped,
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
    output logic                                             dlv_valid,
    output dlv_t                                             dlv_data,
    input  logic                                             dlv_popped,
    output logic                                             free_valid,
    output isz_pkg::pidx_t                                   free_data,
    input  logic                                             free_popped
);

  import isz_pkg::*;

  localparam int WRITES = 3;
  localparam int STEP_W = $clog2(WALK_STEPS + 1);
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_ACQUIRE = 3'd1,
    WALK_GRANT   = 3'd2,
    WALK_STEP    = 3'd3,
    WALK_RELEASE = 3'd4,
    WALK_SCAN    = 3'd5
  } walk_state_e;

  typedef struct packed {
    pidx_t                 idx;
    logic [TTT_GROUPS-1:0] mask;
    pidx_t                 link;
  } ttt_write_t;

  typedef struct packed {
    logic  token;
    conn_t conn;
  } inner_t;

  typedef enum logic [1:0] {
    RESUME_NONE = 2'd0,
    RESUME_SCAN = 2'd1,
    RESUME_HELD = 2'd2
  } resume_e;

  conn_t        walk_conn;
  logic         walk_token;
  resume_e      walk_resume;
  resume_e      resume;

  // Request queues, internal ones first
  logic         outer_valid;
  conn_t        outer_conn;
  logic         outer_ready;
  logic         queued_valid;
  inner_t       queued;
  inner_t       answer_entry;
  logic         start;
  logic         take_resume;
  logic         take_inner;
  logic   [1:0] unused_outer_level;
  logic         unused_popped;

  assign held_ready = outer_ready && init_done;

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(2)
  ) u_outer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(held_valid && init_done),
      .s_ready(outer_ready),
      .s_data (held_conn),
      .m_valid(outer_valid),
      .m_ready(start && !take_resume && !take_inner),
      .m_data (outer_conn),
      .level  (unused_outer_level)
  );

  // A walk keeps the answer engine's credit until it ends without resuming
  assign answer_entry.token = 1'b1;
  assign answer_entry.conn  = inner_conn;

  isz_txn_queue #(
      .T      (inner_t),
      .WRITERS(1),
      .SHARE  ('{INNER_CREDITS, 0, 0, 0})
  ) u_inner (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inner_valid),
      .s_data (answer_entry),
      .m_valid(queued_valid),
      .m_ready(start && !take_resume && take_inner),
      .m_data (queued),
      .popped (unused_popped)
  );

  // Output credits and the step budget
  logic [CREDIT_W-1:0] dlv_credits;
  logic [CREDIT_W-1:0] free_credits;
  logic [  STEP_W-1:0] budget;
  logic [  STEP_W-1:0] budget_next;
  logic [  STEP_W-1:0] steps;
  logic [  STEP_W-1:0] delivered;
  logic [  STEP_W-1:0] skipped;

  always_comb begin
    budget_next = STEP_W'(WALK_STEPS);
    if (32'(dlv_credits) < WALK_STEPS) budget_next = STEP_W'(dlv_credits);
    if (32'(free_credits) < 32'(budget_next)) budget_next = STEP_W'(free_credits);
  end

  walk_state_e state;

  // A walk cut at the step limit resumes before any other walk, so no other walk of its
  // connection runs between its locks and sees half a scan
  assign take_resume = resume != RESUME_NONE;
  assign take_inner = queued_valid;
  assign start = state == WALK_IDLE && init_done && (take_resume || queued_valid || outer_valid) &&
                 dlv_credits != '0 && free_credits != '0;

  // Walk registers
  ctx_rcv_t                walk_rcv;
  ctx_txn_t                walk_txn;
  logic                    changed;
  logic                    done;
  logic       [STEP_W-1:0] reads;
  pidx_t                   cur;
  logic                    read_want;
  logic                    flight_1;
  logic                    flight_2;
  logic                    entry_valid;
  ttt_t                    entry;
  ttt_write_t              step_write   [WRITES];
  logic       [WRITES-1:0] step_need;
  logic       [WRITES-1:0] step_written;
  ttt_dyn_t                step_dyn;
  logic                    writes_first;
  logic                    free_pending;
  pidx_t                   free_idx;
  logic       [WRITES-1:0] write_left;
  logic       [WRITES-1:0] write_pick;
  logic                    port_take;
  logic                    port_write;

  assign acq_valid = state == WALK_ACQUIRE;
  assign acq_conn  = walk_conn;

  // Find the lowest RSN that waits for an RNR redelivery
  logic               scan_step;
  logic               scan_nack;
  logic               scan_check;
  logic               scan_valid;
  logic               scan_restart;
  logic               waiting;
  logic               scan_last;
  logic               scan_switch;
  logic               scan_more;
  pidx_t              scan_next;
  logic               found_valid;
  rsn_t               found_rsn;
  logic               found_lower;

  // The entry a resumed scan stopped at may have left its list between the locks. The scan
  // then starts again from the list heads, because its links no longer lead to the tail.
  assign scan_step = state == WALK_SCAN && entry_valid;
  assign scan_valid = entry.st.conn == walk_conn &&
      entry.dyn.state == (scan_nack ? TTT_NACKED : TTT_RNR_WAIT);
  assign scan_restart = scan_check && !scan_valid;
  assign waiting = !scan_restart && (scan_nack ?
      entry.dyn.state == TTT_NACKED && entry.dyn.nack_kind == NK_RNR :
      entry.dyn.state == TTT_RNR_WAIT);
  assign scan_last = !scan_restart &&
      (scan_nack ? cur == walk_rcv.nack.tail : cur == walk_txn.target_rnr_q.tail);
  assign scan_switch = scan_last && !scan_nack && walk_rcv.nack.valid;
  assign scan_more = (!scan_last || scan_switch) && reads + 1'b1 < STEP_W'(WALK_STEPS);
  assign scan_next = scan_restart ?
      (walk_txn.target_rnr_q.valid ? walk_txn.target_rnr_q.head : walk_rcv.nack.head) :
      scan_switch ? walk_rcv.nack.head : scan_nack ? entry.nack_next : entry.work_next;
  assign found_lower = waiting && (!found_valid || psn_lt(entry.st.rsn, found_rsn));

  // End the scan at the last entry or at once with both lists empty, and stop it for this lock
  // at the step limit
  logic scan_end;
  logic scan_cut;
  logic found_any;
  logic blocked_next;
  rsn_t blocked_rsn_next;
  rsn_t found_low;
  logic held_room;

  assign scan_end = state == WALK_SCAN && (scan_step ? scan_last && !scan_switch :
                    !read_want && !entry_valid && !flight_1 && !flight_2);
  assign scan_cut = scan_step && !scan_more && (!scan_last || scan_switch);
  assign found_any = found_valid || (scan_step && found_lower);

  // Keep a block on a blocker that was delivered again. It is with the ULP and no longer waits,
  // and only its answer or a resync may move the block on, so later RSNs never pass it.
  assign found_low = scan_step && found_lower ? entry.st.rsn : found_rsn;
  assign blocked_next = found_any || walk_rcv.rnr_blocked;
  assign blocked_rsn_next = !found_any ? walk_rcv.rnr_blocked_rsn :
      walk_rcv.rnr_blocked && psn_lt(walk_rcv.rnr_blocked_rsn, found_low) ?
      walk_rcv.rnr_blocked_rsn : found_low;
  assign held_room = reads + STEP_W'(scan_step) < STEP_W'(WALK_STEPS);

  // Decide one held entry
  logic decide;
  logic next_ok;
  logic deliver;
  logic skip;
  logic last;
  logic more;
  logic is_head;
  logic is_tail;

  assign decide  = state == WALK_STEP && entry_valid && write_left == '0;
  assign next_ok = entry.st.rsn == walk_rcv.next_dlv_rsn;
  assign deliver = next_ok && entry.dyn.state == TTT_HELD;
  assign skip    = next_ok && entry.dyn.state == TTT_CLOSED;
  assign last    = cur == walk_rcv.held.tail;
  assign more    = !last && steps + 1'b1 < budget && reads + 1'b1 < STEP_W'(WALK_STEPS);
  assign is_head = cur == walk_txn.ttt_list.head;
  assign is_tail = cur == walk_txn.ttt_list.tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= WALK_IDLE;
      read_want    <= 1'b0;
      flight_1     <= 1'b0;
      flight_2     <= 1'b0;
      entry_valid  <= 1'b0;
      step_need    <= '0;
      step_written <= '0;
      free_pending <= 1'b0;
      done         <= 1'b0;
      resume       <= RESUME_NONE;
    end else begin
      flight_1 <= port_take && !port_write;
      flight_2 <= flight_1;
      if (flight_2) entry_valid <= 1'b1;
      if (port_take && !port_write) read_want <= 1'b0;
      if (port_take && port_write) step_written <= step_written | write_pick;
      if (free_valid) free_pending <= 1'b0;

      case (state)
        WALK_IDLE: begin
          if (start) state <= WALK_ACQUIRE;
          if (start && take_resume) resume <= RESUME_NONE;
        end
        WALK_ACQUIRE: if (acq_ready) state <= WALK_GRANT;
        WALK_GRANT: begin
          if (gnt_valid) begin
            done      <= 1'b0;
            step_need <= '0;
            if (!gnt_ctx.ctl.ordered || gnt_ctx.ctl.state != CONN_ACTIVE) begin
              state <= WALK_RELEASE;
            end else if (walk_resume == RESUME_HELD) begin
              // Held steps go on without a new scan. A block set since is left to its own walk.
              read_want <= gnt_ctx.rcv.held.valid && !gnt_ctx.rcv.rnr_blocked;
              state     <= gnt_ctx.rcv.held.valid && !gnt_ctx.rcv.rnr_blocked ? WALK_STEP :
                                                                                  WALK_RELEASE;
            end else if (gnt_ctx.txn.target_rnr_q.valid || gnt_ctx.rcv.nack.valid ||
                         gnt_ctx.rcv.rnr_blocked) begin
              read_want <= gnt_ctx.txn.target_rnr_q.valid || gnt_ctx.rcv.nack.valid;
              state     <= WALK_SCAN;
            end else if (gnt_ctx.rcv.held.valid) begin
              read_want <= 1'b1;
              state     <= WALK_STEP;
            end else begin
              state <= WALK_RELEASE;
            end
          end
        end

        // Block at the lowest waiting RSN, or deliver held entries when none waits
        WALK_SCAN: begin
          if (scan_step) begin
            entry_valid <= 1'b0;
            if (scan_more) read_want <= 1'b1;
          end
          if (scan_cut) begin
            resume <= RESUME_SCAN;
            state  <= WALK_RELEASE;
          end
          if (scan_end) begin
            if (blocked_next || !walk_rcv.held.valid) begin
              state <= WALK_RELEASE;
            end else if (held_room) begin
              read_want <= 1'b1;
              state     <= WALK_STEP;
            end else begin
              resume <= RESUME_HELD;
              state  <= WALK_RELEASE;
            end
          end
        end
        WALK_STEP: begin
          if (decide) begin
            entry_valid <= 1'b0;
            step_written <= '0;
            step_need <= {
              deliver || skip, skip && !is_head && !is_tail, skip && !is_head && !is_tail
            };
            free_pending <= skip;
            if ((deliver || skip) && more) read_want <= 1'b1;
            else done <= 1'b1;
            if ((deliver || skip) && !last && !more) resume <= RESUME_HELD;
          end
          if (done && write_left == '0 && !free_pending) state <= WALK_RELEASE;
        end
        WALK_RELEASE: if (rel_ready) state <= WALK_IDLE;
        default:      state <= WALK_IDLE;
      endcase
    end
  end

  // Step through the held list
  always_ff @(posedge clk) begin
    if (start) begin
      walk_resume <= resume;
      if (!take_resume) begin
        walk_conn  <= take_inner ? queued.conn : outer_conn;
        walk_token <= take_inner && queued.token;
      end
      budget <= budget_next;
    end

    // A resumed scan keeps its place and what it found, if its lists still hold entries
    if (state == WALK_GRANT && gnt_valid) begin
      walk_rcv   <= gnt_ctx.rcv;
      walk_txn   <= gnt_ctx.txn;
      scan_check <= 1'b0;
      if (walk_resume == RESUME_SCAN &&
          (gnt_ctx.txn.target_rnr_q.valid || gnt_ctx.rcv.nack.valid)) begin
        scan_check <= 1'b1;
      end else begin
        scan_nack   <= !gnt_ctx.txn.target_rnr_q.valid;
        found_valid <= 1'b0;
        if (gnt_ctx.txn.target_rnr_q.valid) cur <= gnt_ctx.txn.target_rnr_q.head;
        else if (gnt_ctx.rcv.nack.valid) cur <= gnt_ctx.rcv.nack.head;
        else cur <= gnt_ctx.rcv.held.head;
      end
      if (walk_resume == RESUME_HELD) cur <= gnt_ctx.rcv.held.head;
      changed   <= 1'b0;
      reads     <= '0;
      steps     <= '0;
      delivered <= '0;
      skipped   <= '0;
      for (int w = 0; w < WRITES; w++) step_write[w] <= '0;
    end
    if (flight_2) entry <= ttt_rsp_rdata;

    if (scan_step) begin
      reads      <= reads + 1'b1;
      scan_check <= 1'b0;
      scan_nack  <= scan_restart ? !walk_txn.target_rnr_q.valid : scan_nack || scan_switch;
      cur        <= scan_next;
      if (scan_restart) found_valid <= 1'b0;
      if (found_lower) begin
        found_valid <= 1'b1;
        found_rsn   <= entry.st.rsn;
      end
    end

    // Record the scan result in the context
    if (scan_end) begin
      changed                  <= 1'b1;
      cur                      <= walk_rcv.held.head;
      walk_rcv.rnr_blocked     <= blocked_next;
      walk_rcv.rnr_blocked_rsn <= blocked_rsn_next;
    end

    if (decide) begin
      step_dyn     <= entry.dyn;
      writes_first <= skip;
      free_idx     <= cur;
      if (deliver || skip) begin
        changed                       <= 1'b1;
        steps                         <= steps + 1'b1;
        reads                         <= reads + 1'b1;
        cur                           <= entry.work_next;
        walk_rcv.next_dlv_rsn         <= walk_rcv.next_dlv_rsn + 1'b1;
        walk_rcv.held.head            <= entry.work_next;
        walk_rcv.held.valid           <= !last;
        step_write[2].idx             <= cur;
        step_write[2].mask            <= '0;
        step_write[2].mask[TTT_G_DYN] <= 1'b1;
      end
      if (deliver) begin
        delivered      <= delivered + 1'b1;
        step_dyn.state <= TTT_WITH_ULP;
      end

      // Free a closed entry instead of delivering it
      if (skip) begin
        skipped            <= skipped + 1'b1;
        step_dyn.state     <= TTT_FREE;
        walk_txn.ttt_count <= walk_txn.ttt_count - 1'b1;
        if (is_head && is_tail) walk_txn.ttt_list.valid <= 1'b0;
        else if (is_head) walk_txn.ttt_list.head <= entry.list_next;
        else if (is_tail) walk_txn.ttt_list.tail <= entry.list_prev;
        if (!is_head && !is_tail) begin
          step_write[0].idx <= entry.list_prev;
          step_write[0].mask <= '0;
          step_write[0].mask[TTT_G_LIST_NEXT] <= 1'b1;
          step_write[0].link <= entry.list_next;
          step_write[1].idx <= entry.list_next;
          step_write[1].mask <= '0;
          step_write[1].mask[TTT_G_LIST_PREV] <= 1'b1;
          step_write[1].link <= entry.list_prev;
        end
      end
    end
  end

  // Deliver at once, free after the entry is written
  always_comb begin
    dlv_data         = '0;
    dlv_data.conn    = walk_conn;
    dlv_data.op      = entry.st.op;
    dlv_data.rsn     = entry.st.rsn;
    dlv_data.psn     = entry.st.psn;
    dlv_data.length  = entry.st.length;
    dlv_data.handle  = entry.st.handle;
    dlv_data.ttt_idx = cur;
    dlv_data.atag    = entry.st.atag;
    dlv_data.retry   = 1'b0;
  end

  assign dlv_valid  = decide && deliver;
  assign free_valid = free_pending && write_left == '0;
  assign free_data  = free_idx;

  // Share the port between the next read and this step's writes
  always_comb begin
    write_left = step_need & ~step_written;
  end
  assign write_pick = write_left & (~write_left + 1'b1);

  assign port_write = write_left != '0 && (writes_first || !read_want);
  assign ttt_valid  = read_want || write_left != '0;
  assign ttt_write  = port_write;
  assign port_take  = ttt_valid && ttt_ready;

  always_comb begin
    ttt_idx       = cur;
    ttt_mask      = '0;
    ttt_wdata     = '0;
    ttt_wdata.dyn = step_dyn;
    if (port_write) begin
      for (int w = 0; w < WRITES; w++) begin
        if (write_pick[w]) begin
          ttt_idx             = step_write[w].idx;
          ttt_mask            = step_write[w].mask;
          ttt_wdata.list_next = step_write[w].link;
          ttt_wdata.list_prev = step_write[w].link;
        end
      end
    end
  end

  // Release, and resume a walk that ran out of steps
  assign rel_valid    = state == WALK_RELEASE;
  assign rel_conn     = walk_conn;
  assign rel_mask     = changed ? seg_mask_t'((1 << SEG_RCV) | (1 << SEG_TXN)) : '0;
  assign rel_rcv      = walk_rcv;
  assign rel_txn      = walk_txn;
  assign inner_popped = rel_valid && rel_ready && resume == RESUME_NONE && walk_token;

  // Reserve the budget at start, return what the walk did not use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_credits  <= FULL_CREDITS;
      free_credits <= FULL_CREDITS;
    end else begin
      dlv_credits <= dlv_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(dlv_popped) +
          (rel_valid && rel_ready ? CREDIT_W'(budget - delivered) : '0);
      free_credits <= free_credits - (start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(free_popped) +
          (rel_valid && rel_ready ? CREDIT_W'(budget - skipped) : '0);
    end
  end

  // Segments that only other engines change
  logic unused_segments;

  assign unused_segments = ^{gnt_ctx.rwin, gnt_ctx.snd};

  // NACK links this walk never follows
  logic unused_fields;

  assign unused_fields = ^{entry.nack_next, entry.nack_prev};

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
      gnt_valid |-> state == WALK_GRANT && gnt_conn == walk_conn);

  a_entry_of_connection :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide |-> entry.st.conn == walk_conn);

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flight_2 |-> ttt_rsp_valid);

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == WALK_SCAN || state == WALK_STEP |-> 32'(reads) <= WALK_STEPS);

  a_resume_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start && take_resume |=> walk_conn == $past(walk_conn));

  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ttt_valid && !ttt_ready |=> ttt_valid && $stable(
      ttt_write
  ) && $stable(
      ttt_idx
  ) && $stable(
      ttt_mask
  ));

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == WALK_STEP |-> steps <= budget && 32'(budget) <= WALK_STEPS &&
      delivered + skipped == steps);

  a_released_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_valid |-> write_left == '0 && !free_pending && !read_want && !flight_1 && !flight_2);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dlv_credits <= FULL_CREDITS && free_credits <= FULL_CREDITS);
`endif

endmodule
