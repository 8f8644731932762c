// Context store client port

module isz_ctx_port #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    parameter isz_pkg::seg_mask_t VIEW = '1,
    localparam int LINE_W = $clog2(CFG.cache_lines),
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic           acq_valid,
    output logic           acq_ready,
    input  isz_pkg::conn_t acq_conn,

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

    output logic                            drain_valid,
    output isz_pkg::conn_t                  drain_conn,
    output logic               [SLOT_W-1:0] drain_slot,
    output logic               [LINE_W-1:0] drain_line,
    output isz_pkg::seg_mask_t              drain_mask,
    input  logic                            drain_take,
    output isz_pkg::ctx_t                   release_data
);

  typedef logic [SLOT_W-1:0] slot_t;

  // Offset of a segment within the packed view
  function automatic int view_lsb(int seg);
    int lsb;
    lsb = 0;
    for (int t = 0; t < seg; t++) if (VIEW[t]) lsb += isz_pkg::seg_width(t);
    return lsb;
  endfunction

  localparam int VIEW_W = view_lsb(isz_pkg::NUM_SEGS);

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
  order_t                                                  order_entry;
  order_t                                                  order_head;
  logic               [          MAX_HELD-1:0]             release_match;
  logic                                                    release_hit;
  slot_t                                                   release_slot;
  logic               [            VIEW_W-1:0]             release_view;
  logic               [            VIEW_W-1:0]             stored_view;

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

  assign admit_valid = waiting_valid || accept;
  assign admit_slot  = waiting_valid ? waiting_slot : free_slot;
  assign admit_conn  = waiting_valid ? slot_conn[waiting_slot] : acq_conn;
  assign wait_push   = accept && (waiting_valid || !admit_take);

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
        slot_state[release_slot] <= SLOT_RELEASED;
        slot_mask[release_slot]  <= rel_mask;
      end
      if (drain_take) slot_state[drain_slot] <= SLOT_FREE;
    end
  end

  // Buffer released contexts here, because any number of ports can release into one slice in a
  // cycle and the slice writes one release per cycle. The write enable is rel_valid alone, to
  // keep the slot match off the enable net of every macro. A release always matches a slot.
  // Keep only the segments of the port's view
  for (genvar seg = 0; seg < isz_pkg::NUM_SEGS; seg++) begin : g_view
    localparam int LSB = isz_pkg::seg_lsb(seg);
    localparam int WIDTH = isz_pkg::seg_width(seg);

    if (VIEW[seg]) begin : g_kept
      assign release_view[view_lsb(seg)+:WIDTH] = rel_ctx[LSB+:WIDTH];
      assign release_data[LSB+:WIDTH] = stored_view[view_lsb(seg)+:WIDTH];
    end else begin : g_dropped
      logic [WIDTH-1:0] unused_segment;

      assign unused_segment = rel_ctx[LSB+:WIDTH];
      assign release_data[LSB+:WIDTH] = '0;
    end
  end

  isz_ram_1r1w #(
      .DEPTH(MAX_HELD),
      .WIDTH(VIEW_W)
  ) u_release_ram (
      .clk  (clk),
      .re   (drain_take),
      .raddr(drain_slot),
      .rdata(stored_view),
      .we   (rel_valid),
      .waddr(release_slot),
      .wdata(release_view)
  );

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

  a_admit_of_waiting_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      admit_take && waiting_valid |-> slot_state[admit_slot] == SLOT_WAIT);

  a_grant_of_queued_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_take |-> slot_state[grant_slot] == SLOT_QUEUED);
`endif

endmodule
