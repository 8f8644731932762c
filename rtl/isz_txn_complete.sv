// Completion walk

module isz_txn_complete #(
    parameter type cpl_t = isz_pkg::ulp_cpl_t,
    parameter int OUTPUT_CREDITS = 8,
    parameter int WALK_STEPS = 8,
    localparam int CREDIT_W = $clog2(OUTPUT_CREDITS + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              init_done,
    // Walk service
    input  logic                                              cw_req_valid,
    output logic                                              cw_req_ready,
    input  isz_pkg::conn_t                                    cw_req_conn,
    input  isz_txn_pkg::walk_view_t                           cw_req_ctx,
    output logic                                              cw_rsp_valid,
    output isz_pkg::ctx_txn_t                                 cw_rsp_txn,
    output logic                                              cw_rsp_more,
    // ITT reads
    output logic                                              itw_req_valid,
    input  logic                                              itw_req_ready,
    output logic                                              itw_req_write,
    output isz_pkg::pidx_t                                    itw_req_idx,
    output logic                    [isz_pkg::ITT_GROUPS-1:0] itw_req_mask,
    output isz_pkg::itt_t                                     itw_req_wdata,
    input  logic                                              itw_rsp_valid,
    input  isz_pkg::itt_t                                     itw_rsp_rdata,
    // Output queues
    output logic                                              cpl_valid,
    output cpl_t                                              cpl_data,
    input  logic                                              cpl_popped,
    output logic                                              free_valid,
    output logic                    [      isz_pkg::POOL_W:0] free_data,
    input  logic                                              free_popped
);

  import isz_pkg::*;

  localparam int STEP_W = $clog2(WALK_STEPS + 1);
  localparam logic [CREDIT_W-1:0] FULL_CREDITS = CREDIT_W'(OUTPUT_CREDITS);

  typedef enum logic [1:0] {
    CW_IDLE  = 2'd0,
    CW_WALK  = 2'd1,
    CW_DRAIN = 2'd2
  } cw_state_e;

  cw_state_e                state;

  // Output credits and the step budget
  logic      [CREDIT_W-1:0] cpl_credits;
  logic      [CREDIT_W-1:0] free_credits;
  logic      [  STEP_W-1:0] budget_next;
  logic      [  STEP_W-1:0] budget;
  logic      [  STEP_W-1:0] steps;
  logic      [  STEP_W-1:0] reported;
  logic                     accept;
  logic                     walk_start;
  logic                     finish;

  always_comb begin
    budget_next = STEP_W'(WALK_STEPS);
    if (32'(cpl_credits) < WALK_STEPS) budget_next = STEP_W'(cpl_credits);
    if (32'(free_credits) < 32'(budget_next)) budget_next = STEP_W'(free_credits);
  end

  assign cw_req_ready = state == CW_IDLE && init_done;
  assign accept       = cw_req_valid && cw_req_ready;
  assign walk_start   = accept && cw_req_ctx.txn.itt_list.valid && budget_next != '0;

  // Walk registers
  conn_t                   conn;
  ctx_txn_t                txn;
  logic                    ordered;
  psn_t                    ack_base;
  logic     [DATA_WIN-1:0] ack_bitmap;
  pidx_t                   cur;
  logic                    read_want;
  pidx_t                   read_idx;
  logic     [         1:0] flight;
  logic     [         1:0] live;
  logic                    arrive;

  assign arrive = flight[1] && live[1];

  // Decide on the list head
  itt_t e;
  psn_t delta;
  logic acked;
  logic pull;
  logic report;
  logic silent;
  logic take;
  logic last;
  logic more;
  logic speculate;
  logic held;
  logic hold_report;

  assign e = itw_rsp_rdata;
  assign delta = e.dyn.psn - ack_base;
  assign acked = delta[PSN_W-1] || (delta < PSN_W'(DATA_WIN) && ack_bitmap[delta[DWIN_W-2:0]]);
  assign pull = e.st.op == OP_PULL;
  assign silent = e.dyn.state == ITT_REPORTED;
  assign held = e.dyn.state == ITT_RESYNC_WAIT || e.dyn.state == ITT_RESYNC_REPORTED;
  assign report = !held && (e.dyn.state == ITT_COMPLETE ||
                  (!pull && acked && e.dyn.state != ITT_QUEUED && !silent) ||
                  (pull && ordered && e.dyn.data_received && !silent));
  // Report a push that a NACK ended, and keep it on the list until its resync has left
  assign hold_report = arrive && e.dyn.state == ITT_RESYNC_WAIT;
  assign take = arrive && (report || silent);
  assign last = cur == txn.itt_list.tail;
  assign more = !last && steps + 1'b1 < budget;

  // State write of a held entry
  logic  write_want;
  pidx_t write_idx;
  itt_t  write_entry;

  // Read the next entry before the decision on this one is known
  assign speculate = arrive && !last && steps + 1'b1 < budget;
  assign itw_req_valid = read_want || speculate || write_want;
  assign itw_req_idx = write_want ? write_idx : read_want ? read_idx : e.rsn_next;
  assign itw_req_write = write_want;
  assign itw_req_mask = write_want ? ITT_GROUPS'(1) << ITT_G_DYN : '0;
  assign itw_req_wdata = write_entry;

  // Finish on the first entry that is not done, or at the budget
  assign finish = state == CW_WALK && arrive && !(take && more);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= CW_IDLE;
      read_want    <= 1'b0;
      write_want   <= 1'b0;
      flight       <= '0;
      live         <= '0;
      cw_rsp_valid <= 1'b0;
    end else begin
      flight       <= {flight[0], itw_req_valid && itw_req_ready && !itw_req_write};
      live         <= {live[0] && !finish, itw_req_valid && itw_req_ready && !finish};
      cw_rsp_valid <= 1'b0;
      if (itw_req_valid && itw_req_ready) read_want <= 1'b0;
      else if (speculate) read_want <= 1'b1;

      case (state)
        CW_IDLE: begin
          if (walk_start) begin
            state     <= CW_WALK;
            read_want <= 1'b1;
          end else if (accept) begin
            cw_rsp_valid <= 1'b1;
          end
        end
        CW_WALK: begin
          if (finish) begin
            cw_rsp_valid <= !hold_report;
            write_want   <= hold_report;
            read_want    <= 1'b0;
            state        <= CW_DRAIN;
          end
        end
        // Answer once the state write is taken, so it lands before the lock is released
        CW_DRAIN: begin
          if (write_want && itw_req_ready) begin
            write_want   <= 1'b0;
            cw_rsp_valid <= 1'b1;
          end
          if (flight == '0 && !write_want) state <= CW_IDLE;
        end
        default: state <= CW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      conn        <= cw_req_conn;
      txn         <= cw_req_ctx.txn;
      ordered     <= cw_req_ctx.ctl.ordered;
      ack_base    <= cw_req_ctx.peer.ack_base;
      ack_bitmap  <= cw_req_ctx.peer.ack_bitmap;
      cur         <= cw_req_ctx.txn.itt_list.head;
      read_idx    <= cw_req_ctx.txn.itt_list.head;
      budget      <= budget_next;
      steps       <= '0;
      reported    <= '0;
      cw_rsp_more <= cw_req_ctx.txn.itt_list.valid;
    end
    if (speculate) read_idx <= e.rsn_next;
    if (take) begin
      steps              <= steps + 1'b1;
      reported           <= reported + STEP_W'(report);
      cur                <= e.rsn_next;
      txn.itt_count      <= txn.itt_count - 1'b1;
      txn.itt_list.head  <= e.rsn_next;
      txn.itt_list.valid <= !last;
    end
    if (finish) cw_rsp_more <= take && !last;
    if (hold_report) begin
      write_idx             <= cur;
      write_entry           <= '0;
      write_entry.dyn       <= e.dyn;
      write_entry.dyn.state <= ITT_RESYNC_REPORTED;
    end
  end

  assign cw_rsp_txn = txn;

  // Report and free each finished entry
  always_comb begin
    cpl_data        = '0;
    cpl_data.conn   = e.st.conn;
    cpl_data.op     = e.st.op;
    cpl_data.tag    = e.st.tag;
    cpl_data.rsn    = e.st.rsn;
    cpl_data.status = e.dyn.status;
    cpl_data.code   = e.dyn.code;
    cpl_data.length = pull && e.dyn.data_received && e.dyn.status == ST_SUCCESS ?
        e.dyn.received_length : e.st.length;
  end

  assign cpl_valid  = (take && report) || hold_report;
  assign free_valid = take;
  assign free_data  = {pull, cur};

  // Reserve the budget at the start, return what the walk did not use
  logic [STEP_W-1:0] cpl_unused;
  logic [STEP_W-1:0] free_unused;

  assign cpl_unused  = budget - reported - STEP_W'(cpl_valid);
  assign free_unused = budget - steps - STEP_W'(take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_credits  <= FULL_CREDITS;
      free_credits <= FULL_CREDITS;
    end else begin
      cpl_credits <= cpl_credits - (walk_start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(cpl_popped) + (finish ? CREDIT_W'(cpl_unused) : '0);
      free_credits <= free_credits - (walk_start ? CREDIT_W'(budget_next) : '0) +
          CREDIT_W'(free_popped) + (finish ? CREDIT_W'(free_unused) : '0);
    end
  end

  // Fields this walk leaves alone
  logic unused_fields;

  assign unused_fields = ^{cw_req_conn, e.q_next};

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flight[1] |-> itw_rsp_valid);

  a_one_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itw_req_valid && itw_req_ready && !itw_req_write |-> !flight[0] && !(flight[1] && !arrive));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      itw_req_valid && !itw_req_ready && !finish |=> itw_req_valid && $stable(
      itw_req_idx
  ));

  a_entry_of_connection :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> e.st.conn == conn);

  a_steps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == CW_WALK |-> steps <= budget && reported <= steps);

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cw_rsp_valid |=> !cw_rsp_valid);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_credits <= FULL_CREDITS && free_credits <= FULL_CREDITS);
`endif

endmodule
