// Context store client port

module isz_ctx_port #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    parameter isz_pkg::seg_mask_t VIEW = '1,
    parameter bit DIRECT = 1'b0,
    parameter bit PASS = 1'b0,
    localparam int LINE_W = $clog2(CFG.cache_lines),
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1,
    localparam int VIEW_W = (VIEW[0] ? isz_pkg::seg_width(0) : 0) + (VIEW[1] ? isz_pkg::seg_width(1) : 0)
        + (VIEW[2] ? isz_pkg::seg_width(2) : 0) + (VIEW[3] ? isz_pkg::seg_width(3) : 0)
        + (VIEW[4] ? isz_pkg::seg_width(4) : 0) + (VIEW[5] ? isz_pkg::seg_width(5) : 0)
        + (VIEW[6] ? isz_pkg::seg_width(6) : 0),
    localparam int BUFFER_W = DIRECT ? 1 : VIEW_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic           acq_valid,
    output logic           acq_ready,
    input  isz_pkg::conn_t acq_conn,
    output logic [SLOT_W-1:0] acq_slot,

    input logic               rel_valid,
    input isz_pkg::conn_t     rel_conn,
    input isz_pkg::seg_mask_t rel_mask,
    input isz_pkg::ctx_t      rel_ctx,

    output logic                        admit_valid,
    output isz_pkg::conn_t              admit_conn,
    output logic           [SLOT_W-1:0] admit_slot,
    input  logic                        admit_take,
    input  logic           [LINE_W-1:0] admit_line,

    output logic                        grant_valid,
    output isz_pkg::conn_t              grant_conn,
    output logic           [SLOT_W-1:0] grant_slot,
    output logic           [LINE_W-1:0] grant_line,
    input  logic                        grant_take,
    input  logic         [MAX_HELD-1:0] grant_ready,

    output logic                            drain_valid,
    output isz_pkg::conn_t                  drain_conn,
    output logic               [SLOT_W-1:0] drain_slot,
    output logic               [LINE_W-1:0] drain_line,
    output isz_pkg::seg_mask_t              drain_mask,
    input  logic                            drain_take,
    input  logic                            drain_done,
    output logic               [BUFFER_W-1:0] release_view,

    output logic                            direct_valid,
    output logic               [LINE_W-1:0] direct_line,
    output isz_pkg::seg_mask_t              direct_mask
);

  typedef logic [SLOT_W-1:0] slot_t;

  // Offset of a segment within the packed view
  function automatic int view_lsb(int seg);
    int lsb;
    lsb = 0;
    for (int t = 0; t < seg; t++) if (VIEW[t]) lsb += isz_pkg::seg_width(t);
    return lsb;
  endfunction

  typedef struct packed {
    slot_t             slot;
    logic [LINE_W-1:0] line;
  } order_t;

  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_WAIT     = 3'd1,
    SLOT_QUEUED   = 3'd2,
    SLOT_HELD     = 3'd3,
    SLOT_RELEASED = 3'd4
  } slot_state_e;

  slot_state_e        [          MAX_HELD-1:0]             slot_state;
  isz_pkg::conn_t     [          MAX_HELD-1:0]             slot_conn;
  logic               [          MAX_HELD-1:0][LINE_W-1:0] slot_line;
  isz_pkg::seg_mask_t [          MAX_HELD-1:0]             slot_mask;

  logic                                                    free_found;
  slot_t                                                   free_slot;
  logic                                                    accept;
  logic                                                    waiting_valid;
  slot_t                                                   waiting_slot;
  logic                                                    wait_push;
  logic                                                    wait_ready;
  logic               [$clog2(MAX_HELD+1)-1:0]             wait_level;
  logic               [$clog2(MAX_HELD+1)-1:0]             order_level;
  logic                                                    order_ready;
  logic               [          MAX_HELD-1:0]             release_match;
  logic                                                    release_hit;
  slot_t                                                   release_slot;
  slot_t                                                   draining_slot;
  logic                                                    draining;
  logic                                                    admit_blocked;

  // Allocate the lowest free slot. A slot stays taken until its release is drained into the
  // slice, so acq_ready can stay low for a few cycles after a release.
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int k = MAX_HELD - 1; k >= 0; k--) begin
      if (slot_state[k] == SLOT_FREE) begin
        free_found = 1'b1;
        free_slot  = slot_t'(k);
      end
    end
  end

  assign acq_ready = init_done && free_found;
  assign accept = acq_valid && acq_ready;

  // Offer the oldest unadmitted acquire, or a new one straight from the input
  isz_fifo #(
      .T    (slot_t),
      .DEPTH(MAX_HELD)
  ) u_wait_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wait_push),
      .s_ready(wait_ready),
      .s_data (free_slot),
      .m_valid(waiting_valid),
      .m_ready(admit_take),
      .m_data (waiting_slot),
      .level  (wait_level)
  );

  assign admit_slot    = waiting_valid ? waiting_slot : free_slot;
  assign admit_blocked = draining && admit_slot == draining_slot;
  assign admit_valid   = (waiting_valid || accept) && !admit_blocked;
  assign admit_conn  = waiting_valid ? slot_conn[waiting_slot] : acq_conn;
  assign wait_push   = accept && (waiting_valid || !admit_take);

  assign acq_slot = free_slot;

  if (PASS) begin : g_pass
    logic [MAX_HELD-1:0][MAX_HELD-1:0] older;
    logic [MAX_HELD-1:0]               fresh;
    logic [MAX_HELD-1:0]               ready_seen;
    logic [MAX_HELD-1:0]               candidate;

    // Offer a slot in its first cycle after admission, or once the slice has reported it at
    // the head of a ready line. A slot that waits on a held or missing line drops out, so a
    // younger slot of another connection can be granted first. The slice grants each line's
    // waiters in admission order, which keeps the order per connection.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older      <= '0;
        fresh      <= '0;
        ready_seen <= '0;
      end else begin
        fresh      <= '0;
        ready_seen <= grant_ready;
        if (admit_take) begin
          fresh[admit_slot] <= 1'b1;
          for (int k = 0; k < MAX_HELD; k++) begin
            older[admit_slot][k] <= 1'b0;
            older[k][admit_slot] <= SLOT_W'(k) != admit_slot;
          end
        end
      end
    end

    always_comb begin
      for (int k = 0; k < MAX_HELD; k++) begin
        candidate[k] = slot_state[k] == SLOT_QUEUED && (fresh[k] || ready_seen[k]);
      end
    end

    // Pick the oldest candidate
    always_comb begin
      grant_valid = 1'b0;
      grant_slot  = '0;
      for (int k = 0; k < MAX_HELD; k++) begin
        logic passed;
        passed = 1'b0;
        for (int j = 0; j < MAX_HELD; j++) if (candidate[j] && older[j][k]) passed = 1'b1;
        if (candidate[k] && !passed) begin
          grant_valid = 1'b1;
          grant_slot  = slot_t'(k);
        end
      end
    end

    assign grant_line  = slot_line[grant_slot];
    assign order_ready = 1'b1;
    assign order_level = '0;

  end else begin : g_in_order
    order_t order_entry;
    order_t order_head;
    logic   unused_ready;

    // Keep admitted acquires in order for their grants
    assign order_entry = '{slot: admit_slot, line: admit_line};

    isz_fifo #(
        .T    (order_t),
        .DEPTH(MAX_HELD)
    ) u_order_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(admit_take),
        .s_ready(order_ready),
        .s_data (order_entry),
        .m_valid(grant_valid),
        .m_ready(grant_take),
        .m_data (order_head),
        .level  (order_level)
    );

    assign grant_slot = order_head.slot;
    assign grant_line = order_head.line;
    assign unused_ready = ^grant_ready;
  end

  assign grant_conn = slot_conn[grant_slot];

  // Match a release against the held slots
  always_comb begin
    release_hit  = 1'b0;
    release_slot = '0;
    for (int k = 0; k < MAX_HELD; k++) begin
      release_match[k] = slot_state[k] == SLOT_HELD && slot_conn[k] == rel_conn;
      if (release_match[k]) begin
        release_hit  = 1'b1;
        release_slot = release_slot | slot_t'(k);
      end
    end
  end

  // Offer the lowest released slot for draining
  always_comb begin
    drain_valid = 1'b0;
    drain_slot  = '0;
    for (int k = MAX_HELD - 1; k >= 0; k--) begin
      if (slot_state[k] == SLOT_RELEASED) begin
        drain_valid = 1'b1;
        drain_slot  = slot_t'(k);
      end
    end
  end

  assign drain_conn = slot_conn[drain_slot];
  assign drain_line = slot_line[drain_slot];
  assign drain_mask = slot_mask[drain_slot] & VIEW;

  // Advance slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state <= {MAX_HELD{SLOT_FREE}};
      slot_conn  <= '0;
      slot_line  <= '0;
      slot_mask  <= '0;
    end else begin
      if (accept) begin
        slot_state[free_slot] <= SLOT_WAIT;
        slot_conn[free_slot]  <= acq_conn;
      end
      // An acquire admitted in the cycle it arrives goes straight to QUEUED
      if (admit_take) begin
        slot_state[admit_slot] <= SLOT_QUEUED;
        slot_line[admit_slot]  <= admit_line;
      end
      if (grant_take) slot_state[grant_slot] <= SLOT_HELD;
      if (rel_valid && release_hit) begin
        slot_state[release_slot] <= DIRECT ? SLOT_FREE : SLOT_RELEASED;
        slot_mask[release_slot]  <= rel_mask;
      end
      if (drain_take) slot_state[drain_slot] <= SLOT_FREE;
    end
  end

  // A drained slot can take a new acquire at once, but the acquire is not admitted until the
  // slice has written all of the release, because the slot's waiter name is still at the head
  // of the released line's queue until then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining      <= 1'b0;
      draining_slot <= '0;
    end else if (drain_take) begin
      draining      <= 1'b1;
      draining_slot <= drain_slot;
    end else if (drain_done) begin
      draining <= 1'b0;
    end
  end

  // A direct port's release goes to the line RAM in its own cycle, because the slice gives it
  // the write ports of its view ahead of every other writer
  assign direct_valid = DIRECT && rel_valid && release_hit;
  assign direct_line  = slot_line[release_slot];
  assign direct_mask  = rel_mask & VIEW;

  // Buffer the release in the packed view, because several ports can release into one slice
  // in a cycle and each needs a write port of its own. The store takes a direct port's release
  // straight from its bus instead.
  if (DIRECT) begin : g_direct
    logic unused_release;

    assign unused_release = ^rel_ctx;
    assign release_view   = 1'b0;

  end else begin : g_buffer
    logic [VIEW_W-1:0] packed_view;

    for (genvar seg = 0; seg < isz_pkg::NUM_SEGS; seg++) begin : g_view
      localparam int LSB = isz_pkg::seg_lsb(seg);
      localparam int WIDTH = isz_pkg::seg_width(seg);

      if (VIEW[seg]) begin : g_kept
        assign packed_view[view_lsb(seg)+:WIDTH] = rel_ctx[LSB+:WIDTH];
      end else begin : g_dropped
        logic unused_segment;

        assign unused_segment = ^rel_ctx[LSB+:WIDTH];
      end
    end

    // The write enable is rel_valid alone, to keep the slot match off the enable net of every
    // macro. A release always matches a slot. Narrow views stay in macros too, because four
    // views in flops cost more cells than the whole port.
    isz_ram_1r1w #(
        .DEPTH         (MAX_HELD),
        .WIDTH         (VIEW_W),
        .MACRO_MIN_BITS(0)
    ) u_release_ram (
        .clk  (clk),
        .re   (drain_take),
        .raddr(drain_slot),
        .rdata(release_view),
        .we   (rel_valid),
        .waddr(release_slot),
        .wdata(packed_view)
    );
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_acquire_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_conn
  ));

  a_release_of_held_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_valid |-> release_hit);

  a_release_within_view :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_valid |-> (rel_mask & ~VIEW) == '0);

  a_release_one_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_valid |-> $onehot0(release_match));

  a_wait_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wait_push |-> wait_ready);

  a_order_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) admit_take |-> order_ready);

  a_queued_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(wait_level) + 32'(order_level) <= MAX_HELD);

  a_admit_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) admit_take |-> admit_valid);

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grant_take |-> grant_valid);

  a_drain_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain_take |-> drain_valid);

  a_drain_done_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain_done |-> draining);

  a_one_drain_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain_take |-> !draining || drain_done);

  a_admit_of_waiting_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      admit_take && waiting_valid |-> slot_state[admit_slot] == SLOT_WAIT);

  a_grant_of_queued_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_take |-> slot_state[grant_slot] == SLOT_QUEUED);
`endif

endmodule
