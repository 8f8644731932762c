// Paced header release buffer

module isz_tx_release (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  isz_pkg::t1_t                            now_low,
    input  logic                                    paced_valid,
    output logic                                    paced_ready,
    input  isz_tx_pkg::tx_paced_t                   paced_beat,
    output logic [$clog2(isz_tx_pkg::RELEASE_DEPTH+1)-1:0] level,
    output logic                                    head_valid,
    input  logic                                    head_pop,
    output isz_tx_pkg::tx_paced_t                   head,
    output logic                                    depart_valid,
    output isz_pkg::conn_t                          depart_conn,
    output isz_pkg::t1_t                            depart_earliest,
    output isz_pkg::conn_t                          gap_conn,
    input  isz_tx_pkg::depart_t                     gap
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam int DEPTH = RELEASE_DEPTH;
  localparam int SLOT_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  // Pick a header this far ahead of its time, which covers the cycles from the compare to the
  // head of the output queue at 400 MHz. The head is checked against now once more before it
  // leaves, so a slower clock only lets it wait there longer.
  localparam int AHEAD_NS = 12;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DEPTH-1:0] slots_t;

  typedef struct packed {
    tx_paced_t paced;
    slot_t     slot;
    logic      gap_set;
    t1_t       gap_at;
  } staged_t;

  // Entry state
  staged_t out_head;
  staged_t offer;
  slots_t slot_valid;
  slots_t slot_picked;
  slots_t slot_behind;
  slots_t slot_followed;
  slot_t  slot_pred    [DEPTH];
  conn_t  slot_conn    [DEPTH];
  t1_t    slot_due     [DEPTH];
  slots_t slot_gap_set;
  t1_t    slot_gap_at  [DEPTH];
  slots_t slot_due_ok;
  slots_t slot_gap_ok;
  slots_t older_than   [DEPTH];

  // Pick the lowest free slot for an insert
  logic   insert;
  slot_t  insert_slot;
  logic   free_any;

  always_comb begin
    insert_slot = '0;
    free_any    = 1'b0;
    for (int j = DEPTH - 1; j >= 0; j--) begin
      if (!slot_valid[j]) begin
        insert_slot = slot_t'(j);
        free_any    = 1'b1;
      end
    end
  end

  assign insert      = paced_valid;
  assign paced_ready = free_any;

  // Departure of the header that went on the stream in the previous cycle
  slot_t  depart_slot;
  pace_t  depart_interval;
  slots_t departing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) depart_valid <= 1'b0;
    else depart_valid <= head_pop;
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      depart_slot     <= offer.slot;
      depart_conn     <= offer.paced.conn;
      depart_interval <= offer.paced.interval;
    end
  end

  assign depart_earliest = now_low + t1_t'(depart_interval);
  assign departing       = depart_valid ? slots_t'(1) << depart_slot : '0;

  // Find the youngest entry of the same connection, which the new one waits behind
  slots_t pred_hits;
  slot_t  pred_slot;
  logic   pred_found;
  logic   insert_after_depart;

  always_comb begin
    pred_slot = '0;
    for (int j = 0; j < DEPTH; j++) begin
      pred_hits[j] = slot_valid[j] && !departing[j] && !slot_followed[j] &&
                     slot_conn[j] == paced_beat.conn;
      if (pred_hits[j]) pred_slot = slot_t'(j);
    end
  end

  assign pred_found = |pred_hits;
  assign insert_after_depart = depart_valid && depart_conn == paced_beat.conn;

  // Look up the connection's last departure for an entry that waits on nothing in the buffer.
  // A departure in the cycle of the lookup is not yet in the table, so it is taken directly.
  logic    lookup_valid;
  slot_t   lookup_slot;
  logic    gap_bypass;
  t1_t     gap_bypass_earliest;
  depart_t gap_now;
  // Only the bits of gap_ahead past PACE_AHEAD_W are read
  // verilator lint_off UNUSEDSIGNAL
  t1_t     gap_ahead;
  // verilator lint_on UNUSEDSIGNAL
  logic    lookup_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      gap_bypass   <= 1'b0;
    end else begin
      lookup_valid <= insert && !pred_found;
      gap_bypass   <= insert_after_depart;
    end
  end

  always_ff @(posedge clk) begin
    lookup_slot         <= insert_slot;
    gap_bypass_earliest <= depart_earliest;
  end

  assign gap_conn   = paced_beat.conn;
  assign gap_now    = gap_bypass ? depart_t'{valid: 1'b1, earliest: gap_bypass_earliest} : gap;
  assign gap_ahead  = gap_now.earliest - now_low;

  // A time further ahead than PACE_AHEAD_W bits is left over from long ago and is ignored
  assign lookup_set = lookup_valid && gap_now.valid && gap_ahead[T1_W-1:PACE_AHEAD_W] == '0;

  // Free the entries behind a departure
  slots_t released;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      released[j] = depart_valid && slot_valid[j] && slot_behind[j] && slot_pred[j] == depart_slot;
    end
  end

  // Compare entries with a time a little ahead of now
  t1_t    now_ahead;

  always_ff @(posedge clk) begin
    now_ahead <= now_low + t1_t'(AHEAD_NS);
  end

  // Pick the oldest entry whose time is near and that waits on no other entry
  logic   pick_room;
  slots_t eligible;
  slots_t pick_hits;
  slot_t  pick_slot;
  logic   pick;

  always_comb begin
    pick_slot = '0;
    for (int j = 0; j < DEPTH; j++) begin
      eligible[j] = slot_valid[j] && !slot_picked[j] && !slot_behind[j] && slot_due_ok[j] &&
                    slot_gap_ok[j];
    end
    for (int j = 0; j < DEPTH; j++) begin
      pick_hits[j] = eligible[j] && (eligible & older_than[j]) == '0;
      if (pick_hits[j]) pick_slot = slot_t'(j);
    end
  end

  assign pick = pick_room && |eligible;

  // Entry updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid    <= '0;
      slot_picked   <= '0;
      slot_behind   <= '0;
      slot_followed <= '0;
      slot_gap_set  <= '0;
      slot_due_ok   <= '0;
      slot_gap_ok   <= '0;
    end else begin
      for (int j = 0; j < DEPTH; j++) begin
        // Leave
        if (departing[j]) begin
          slot_valid[j]    <= 1'b0;
          slot_picked[j]   <= 1'b0;
          slot_followed[j] <= 1'b0;
        end
        if (pick && pick_slot == slot_t'(j)) slot_picked[j] <= 1'b1;

        // Enter
        if (insert && insert_slot == slot_t'(j)) begin
          slot_valid[j]    <= 1'b1;
          slot_picked[j]   <= 1'b0;
          slot_behind[j]   <= pred_found;
          slot_followed[j] <= 1'b0;
          slot_gap_set[j]  <= insert_after_depart;
        end
        if (insert && pred_found && pred_slot == slot_t'(j)) slot_followed[j] <= 1'b1;

        // Take the gap of a departure or of the lookup
        if (released[j]) begin
          slot_behind[j]  <= 1'b0;
          slot_gap_set[j] <= 1'b1;
        end
        if (lookup_set && lookup_slot == slot_t'(j)) slot_gap_set[j] <= 1'b1;

        // Compare with now. A new entry is compared from its input and then from the lookup,
        // and an entry freed by a departure waits a cycle for its new gap.
        if (insert && insert_slot == slot_t'(j)) begin
          slot_due_ok[j] <= t1_before_eq(paced_beat.due, now_ahead);
          slot_gap_ok[j] <= 1'b0;
        end else if (lookup_valid && lookup_slot == slot_t'(j)) begin
          slot_due_ok[j] <= t1_before_eq(slot_due[j], now_ahead);
          slot_gap_ok[j] <= lookup_set ? t1_before_eq(gap_now.earliest, now_ahead) :
              !slot_gap_set[j] || t1_before_eq(slot_gap_at[j], now_ahead);
        end else begin
          slot_due_ok[j] <= t1_before_eq(slot_due[j], now_ahead);
          slot_gap_ok[j] <= !released[j] &&
              (!slot_gap_set[j] || t1_before_eq(slot_gap_at[j], now_ahead));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < DEPTH; j++) begin
      if (insert && insert_slot == slot_t'(j)) begin
        slot_conn[j]   <= paced_beat.conn;
        slot_due[j]    <= paced_beat.due;
        slot_pred[j]   <= pred_slot;
        slot_gap_at[j] <= depart_earliest;
        older_than[j]  <= slot_valid & ~departing;
      end else if (insert) begin
        older_than[j][insert_slot] <= 1'b0;
      end
      if (released[j]) slot_gap_at[j] <= depart_earliest;
      if (lookup_set && lookup_slot == slot_t'(j)) slot_gap_at[j] <= gap_now.earliest;
    end
  end

  // Header data
  tx_paced_t ram_rdata;

  isz_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         ($bits(tx_paced_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (pick),
      .raddr(pick_slot),
      .rdata(ram_rdata),
      .we   (insert),
      .waddr(insert_slot),
      .wdata(paced_beat)
  );

  // Hold picked headers for the stream
  logic                   read_pending;
  slot_t                  read_slot;
  logic                   read_gap_set;
  t1_t                    read_gap_at;
  logic                   out_valid;
  logic                   out_ready;
  staged_t                fresh;
  logic                   use_fresh;
  logic [OUT_LEVEL_W-1:0] out_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_pending <= 1'b0;
    else read_pending <= pick;
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      read_slot    <= pick_slot;
      read_gap_set <= slot_gap_set[pick_slot];
      read_gap_at  <= slot_gap_at[pick_slot];
    end
  end

  assign pick_room = 32'(out_level) + 32'(read_pending) < OUT_DEPTH;

  // Offer a header straight from the RAM when the output queue is empty
  assign fresh = '{paced: ram_rdata, slot: read_slot, gap_set: read_gap_set, gap_at: read_gap_at};
  assign use_fresh = read_pending && !out_valid;
  assign offer = use_fresh ? fresh : out_head;

  isz_fifo #(
      .T    (staged_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending && !(use_fresh && head_pop)),
      .s_ready(out_ready),
      .s_data (fresh),
      .m_valid(out_valid),
      .m_ready(head_pop && !use_fresh),
      .m_data (out_head),
      .level  (out_level)
  );

  // Offer the head only once its time and the connection's interval have passed
  assign head_valid = (out_valid || read_pending) && t1_before_eq(offer.paced.due, now_low) &&
                      (!offer.gap_set || t1_before_eq(offer.gap_at, now_low));
  assign head       = offer.paced;

  // Count entries until their departure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level <= '0;
    else level <= level + LEVEL_W'(insert) - LEVEL_W'(depart_valid);
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  slots_t same_conn_older;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      same_conn_older[j] = slot_valid[j] && slot_conn[j] == slot_conn[pick_slot] &&
                           older_than[pick_slot][j];
    end
  end

  a_insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) paced_valid |-> free_any);

  a_one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(pred_hits));

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(pick_hits));

  a_pop_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_pop |-> head_valid);

  a_pop_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_pop |-> !offer.gap_set || t1_before_eq(offer.gap_at, now_low));

  a_pick_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick |-> same_conn_older == '0);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_pending |-> out_ready);

  a_depart_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      depart_valid |-> slot_valid[depart_slot] && slot_picked[depart_slot]);

  a_level_counts_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(level) == $countones(slot_valid));

  c_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick && (slot_valid & older_than[pick_slot]) != '0);
`endif

endmodule
