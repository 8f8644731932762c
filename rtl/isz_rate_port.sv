// Rate results into the context

module isz_rate_port #(
    parameter int DEPTH = 32,
    parameter int MAX_HELD = 4,
    parameter int ACQUIRE_DELAY = 6
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Results of the rate-update engine. The scheduler takes cwnd and pacing, so res.cwnd,
    // res.pace and res.paced are not read here.
    input  logic                    res_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  isz_rue_pkg::rue_res_t   res,
    // verilator lint_on UNUSEDSIGNAL
    output logic                    room,
    // Context store, rate port
    output logic                    acq_valid,
    input  logic                    acq_ready,
    output isz_pkg::conn_t          acq_conn,
    input  logic                    gnt_valid,
    input  isz_pkg::conn_t          gnt_conn,
    // Of the control segment only gen and state are read. Of the congestion state only the
    // targets are kept, and the rest and the pending flag are replaced.
    // verilator lint_off UNUSEDSIGNAL
    input  isz_rue_pkg::rate_view_t gnt_ctx,
    // verilator lint_on UNUSEDSIGNAL
    output logic                    rel_valid,
    output isz_pkg::conn_t          rel_conn,
    output isz_pkg::seg_mask_t      rel_mask,
    output isz_rue_pkg::rate_view_t rel_ctx,
    // Retriggered events
    output logic                    retrig_valid,
    input  logic                    retrig_ready,
    output isz_rue_pkg::rue_evt_t   retrig_evt,
    output logic                    stale
);

  import isz_pkg::*;

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int HELD_W = $clog2(MAX_HELD + 1);
  localparam int RETRIG_DEPTH = 4;
  // Engine latency plus margin: results already in the pipeline must find a slot
  localparam int ENGINE_SLOTS = 17;

  // Part of a result applied under the lock
  typedef struct packed {
    gen_t                   gen;
    isz_rue_pkg::cc_state_t state;
  } applied_t;

  // Result queue with separate acquire and grant pointers. The connections
  // sit in flops for the acquire, the rest in a RAM read at the grant.
  conn_t                 result_conn[DEPTH];
  logic  [  PTR_W-1:0]   write_ptr;
  logic  [  PTR_W-1:0]   acquire_ptr;
  logic  [  PTR_W-1:0]   grant_ptr;
  logic  [  PTR_W-1:0]   grant_ptr_next;
  logic  [LEVEL_W-1:0]   level;
  logic  [LEVEL_W-1:0]   unacquired;
  logic  [ HELD_W-1:0]   held;
  logic  [        2:0]   retrig_level;
  logic  [        2:0]   retrig_promised;
  logic                  acquire;
  logic                  grant;
  logic [ACQUIRE_DELAY-1:0] arriving;
  logic                  ripe;

  assign room      = (int'(level) + ENGINE_SLOTS) < DEPTH;
  assign acquire   = acq_valid && acq_ready;
  assign grant     = gnt_valid;
  assign acq_valid = (unacquired != 0) && (int'(held) < MAX_HELD) &&
                     (int'(retrig_level) + int'(retrig_promised) < RETRIG_DEPTH);
  assign acq_conn  = result_conn[acquire_ptr];

  always_ff @(posedge clk) begin
    if (res_valid) result_conn[write_ptr] <= res.conn;
  end

  // Hold each result back from the acquire for a few cycles. The same result wakes the
  // connection in the scheduler, and its transmit acquire must be admitted first, so the
  // decision does not wait for this lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arriving <= '0;
    else arriving <= {arriving[ACQUIRE_DELAY-2:0], res_valid};
  end

  assign ripe = arriving[ACQUIRE_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr       <= '0;
      acquire_ptr     <= '0;
      grant_ptr       <= '0;
      level           <= '0;
      unacquired      <= '0;
      held            <= '0;
      retrig_promised <= '0;
    end else begin
      if (res_valid) write_ptr <= write_ptr + 1'b1;
      if (acquire) acquire_ptr <= acquire_ptr + 1'b1;
      grant_ptr       <= grant_ptr_next;
      level           <= level + LEVEL_W'(res_valid) - LEVEL_W'(grant);
      unacquired      <= unacquired + LEVEL_W'(ripe) - LEVEL_W'(acquire);
      held            <= held + HELD_W'(acquire) - HELD_W'(grant);
      retrig_promised <= retrig_promised + 3'(acquire) - 3'(grant);
    end
  end

  // Read the entry of the next grant every cycle. A result is acquired at the
  // earliest in the cycle after its write and granted after that, so the read
  // never meets its own write.
  applied_t current;
  applied_t written;

  assign written.gen    = res.gen;
  assign written.state  = res.state;
  assign grant_ptr_next = grant ? grant_ptr + 1'b1 : grant_ptr;

  isz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(applied_t))
  ) u_results (
      .clk  (clk),
      .re   (1'b1),
      .raddr(grant_ptr_next),
      .rdata(current),
      .we   (res_valid),
      .waddr(write_ptr),
      .wdata(written)
  );

  // Apply the result under the lock and release the congestion segment at once
  // Only an assertion reads retrig_space, because the acquire reserves the retrigger slot
  // verilator lint_off UNUSEDSIGNAL
  logic                  retrig_space;
  // verilator lint_on UNUSEDSIGNAL
  logic                  match;
  logic                  retrigger;
  isz_rue_pkg::rue_evt_t next_evt;
  // Only the targets of the granted state are read
  // verilator lint_off UNUSEDSIGNAL
  isz_rue_pkg::cc_state_t granted_state;
  // verilator lint_on UNUSEDSIGNAL
  isz_rue_pkg::cc_state_t applied_state;

  assign match = (gnt_ctx.ctl.gen == current.gen) && (gnt_ctx.ctl.state == CONN_ACTIVE);

  // Keep the granted targets, because a modify may have written them after the event left
  assign granted_state = isz_rue_pkg::cc_state_t'(gnt_ctx.cc.state);
  assign applied_state = isz_rue_pkg::cc_retarget(
      current.state, granted_state.fabric_target, granted_state.endpoint_target
  );

  always_comb begin
    rel_ctx    = '0;
    rel_ctx.cc = gnt_ctx.cc;
    rel_mask   = '0;
    retrigger  = 1'b0;
    if (match) begin
      rel_ctx.cc.state   = applied_state;
      rel_ctx.cc.pending = 1'b0;
      if (gnt_ctx.cc.retrigger) begin
        rel_ctx.cc.retrigger = 1'b0;
        rel_ctx.cc.pending   = 1'b1;
        retrigger            = 1'b1;
      end
      rel_mask = seg_mask_t'(1) << SEG_CC;
    end
  end

  assign rel_valid = grant;
  assign rel_conn  = gnt_conn;
  assign stale     = grant && !match;

  // Build the retriggered event from the stored sample
  always_comb begin
    next_evt           = '0;
    next_evt.conn      = gnt_conn;
    next_evt.gen       = gnt_ctx.ctl.gen;
    next_evt.kind      = gnt_ctx.cc.sample_kind;
    next_evt.acked     = gnt_ctx.cc.sample_acked;
    next_evt.t1        = gnt_ctx.cc.sample_t1;
    next_evt.rx_time   = gnt_ctx.cc.sample_rx_time;
    next_evt.residence = gnt_ctx.cc.sample_residence;
    next_evt.state     = applied_state;
  end

  isz_fifo #(
      .T    (isz_rue_pkg::rue_evt_t),
      .DEPTH(RETRIG_DEPTH)
  ) u_retrig (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(grant && retrigger),
      .s_ready(retrig_space),
      .s_data (next_evt),
      .m_valid(retrig_valid),
      .m_ready(retrig_ready),
      .m_data (retrig_evt),
      .level  (retrig_level)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    res_valid |-> (int'(level) < DEPTH) || grant);
  a_grant_in_order : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    gnt_valid |-> (gnt_conn == result_conn[grant_ptr]) && (held != 0));
  a_grant_after_write : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    gnt_valid |-> !($past(res_valid) && $past(write_ptr) == grant_ptr));
  a_retrig_space : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    grant && retrigger |-> retrig_space);
  a_held_bound : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(held) <= MAX_HELD);
`endif

endmodule
