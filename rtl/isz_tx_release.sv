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
    output isz_pkg::gen_t                           depart_gen,
    output isz_pkg::t1_t                            depart_earliest,
    output logic                                    depart_last,
    output isz_pkg::conn_t                          gap_conn,
    input  isz_tx_pkg::depart_t                     gap,
    input  isz_pkg::conn_t                          hold_conn,
    input  isz_pkg::gen_t                           hold_gen,
    output logic                                    hold_found
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam int DEPTH = RELEASE_DEPTH;
  localparam int SLOT_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int OUT_DEPTH = 2;

  // Pick a header this far ahead of its time, which covers the cycles from the compare to the
  // head of the output queue at 400 MHz. The head is checked against now once more before it
  // leaves, so a slower clock only lets it wait there longer.
  localparam int AHEAD_NS = 12;

  // Keep waiting times as their low bits only. A time not yet passed is less than
  // 2^PACE_AHEAD_W ns ahead, and a time once passed is kept in a flag, so the short compare
  // never wraps.
  localparam int WAIT_W = PACE_AHEAD_W + 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DEPTH-1:0] slots_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic logic wait_before_eq(wait_t a, wait_t b);
    wait_t diff;
    diff = b - a;
    return !diff[WAIT_W-1];
  endfunction

  function automatic wait_t wait_later(wait_t a, wait_t b);
    return wait_before_eq(a, b) ? b : a;
  endfunction

  // Entry state. The wait time is the due time until a gap is taken, then the later of the
  // two, or the gap alone when the due time had already passed. An entry is marked moved when
  // it takes the gap of a paced departure, because its pacing time and T1 are then its wait time.
  slots_t slot_valid;
  slots_t slot_picked;
  slots_t slot_behind;
  slots_t slot_followed;
  slots_t slot_gap_set;
  slots_t slot_passed;
  slots_t slot_moved;
  slot_t  slot_pred    [DEPTH];
  conn_t  slot_conn    [DEPTH];
  gen_t   slot_gen     [DEPTH];
  wait_t  slot_wait    [DEPTH];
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
  logic      head_ok;
  slot_t     head_slot;
  tx_paced_t ram_rdata;
  slot_t     depart_slot;
  pace_t     depart_interval;
  logic      depart_paced;
  slots_t    departing;
  wait_t     depart_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) depart_valid <= 1'b0;
    else depart_valid <= head_pop;
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      depart_slot     <= head_slot;
      depart_conn     <= ram_rdata.conn;
      depart_gen      <= ram_rdata.gen;
      depart_interval <= ram_rdata.interval;
    end
  end

  assign depart_earliest = now_low + t1_t'(depart_interval);
  assign depart_paced    = depart_interval != '0;
  assign depart_wait     = depart_earliest[WAIT_W-1:0];
  assign departing       = depart_valid ? slots_t'(1) << depart_slot : '0;
  assign depart_last     = !slot_followed[depart_slot];

  // Find the youngest entry of the same connection and generation, which the new one waits
  // behind. A header of an earlier generation leaves on its own time and holds no new one.
  slots_t pred_hits;
  slot_t  pred_slot;
  logic   pred_found;
  logic   insert_after_depart;

  always_comb begin
    pred_slot = '0;
    for (int j = 0; j < DEPTH; j++) begin
      pred_hits[j] = slot_valid[j] && !departing[j] && !slot_followed[j] &&
                     slot_conn[j] == paced_beat.conn && slot_gen[j] == paced_beat.gen;
      if (pred_hits[j]) pred_slot = slot_t'(j);
    end
  end

  assign pred_found = |pred_hits;
  assign insert_after_depart = depart_valid && depart_conn == paced_beat.conn &&
                               depart_gen == paced_beat.gen;

  // Tell the scheduler whether a connection's generation still has a header here, departing
  // and entering ones included
  always_comb begin
    hold_found = paced_valid && paced_beat.conn == hold_conn && paced_beat.gen == hold_gen;
    for (int j = 0; j < DEPTH; j++) begin
      if (slot_valid[j] && slot_conn[j] == hold_conn && slot_gen[j] == hold_gen) begin
        hold_found = 1'b1;
      end
    end
  end

  // Compare entries with a time a little ahead of now
  t1_t   now_ahead;
  wait_t wait_ahead;

  always_ff @(posedge clk) begin
    now_ahead <= now_low + t1_t'(AHEAD_NS);
  end

  assign wait_ahead = now_ahead[WAIT_W-1:0];

  // Compare a new due time in full once, because it may lie far in the past
  logic insert_passed;

  assign insert_passed = t1_before_eq(paced_beat.due, now_ahead);

  // Look up the connection's last departure for an entry that waits on nothing in the buffer.
  // A departure in the cycle of the lookup is not yet in the table, so it is taken directly.
  logic    lookup_valid;
  slot_t   lookup_slot;
  logic    lookup_passed;
  wait_t   lookup_due;
  slots_t  lookup_hold;
  logic    gap_bypass;
  gen_t    gap_bypass_gen;
  t1_t     gap_bypass_earliest;
  gen_t    lookup_gen;
  depart_t gap_now;
  // Only the bits of gap_ahead past PACE_AHEAD_W are read
  // verilator lint_off UNUSEDSIGNAL
  t1_t     gap_ahead;
  // verilator lint_on UNUSEDSIGNAL
  logic    lookup_set;
  wait_t   lookup_gap;
  wait_t   lookup_wait;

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
    lookup_passed       <= insert_passed;
    lookup_due          <= paced_beat.due[WAIT_W-1:0];
    lookup_gen          <= paced_beat.gen;
    gap_bypass_gen      <= depart_gen;
    gap_bypass_earliest <= depart_earliest;
  end

  assign gap_conn   = paced_beat.conn;
  assign gap_now    = gap_bypass ?
      depart_t'{gen: gap_bypass_gen, valid: 1'b1, earliest: gap_bypass_earliest} : gap;
  assign gap_ahead  = gap_now.earliest - now_low;

  // A time further ahead than PACE_AHEAD_W bits is left over from long ago and is ignored.
  // A time in the past fails the same test and is ignored as well, and so does the departure
  // of an earlier generation of the connection.
  assign lookup_set  = lookup_valid && gap_now.valid && gap_now.gen == lookup_gen &&
                       gap_ahead[T1_W-1:PACE_AHEAD_W] == '0;
  assign lookup_gap  = gap_now.earliest[WAIT_W-1:0];
  assign lookup_wait = lookup_passed ? lookup_gap : wait_later(lookup_due, lookup_gap);
  assign lookup_hold = lookup_valid ? slots_t'(1) << lookup_slot : '0;

  // Free the entry behind a departure and merge its due time with the new gap
  slots_t released;
  logic   released_passed;
  wait_t  released_due;
  wait_t  released_wait;

  always_comb begin
    released_passed = 1'b0;
    released_due    = '0;
    for (int j = 0; j < DEPTH; j++) begin
      released[j] = depart_valid && slot_valid[j] && slot_behind[j] && slot_pred[j] == depart_slot;
      released_passed = released_passed | (released[j] & slot_passed[j]);
      released_due    = released_due | (released[j] ? slot_wait[j] : '0);
    end
  end

  assign released_wait = released_passed ? depart_wait : wait_later(released_due, depart_wait);

  // Pick the oldest entry whose time is near and that waits on no other entry
  logic   pick_room;
  slots_t wait_due;
  slots_t eligible;
  slots_t pick_hits;
  slot_t  pick_slot;
  logic   pick;

  always_comb begin
    pick_slot = '0;
    for (int j = 0; j < DEPTH; j++) begin
      wait_due[j] = slot_passed[j] || wait_before_eq(slot_wait[j], wait_ahead);
      eligible[j] = slot_valid[j] && !slot_picked[j] && !slot_behind[j] && !lookup_hold[j] &&
                    slot_passed[j];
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
      slot_passed   <= '0;
      slot_moved    <= '0;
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
          slot_gap_set[j]  <= 1'b0;
          slot_moved[j]    <= 1'b0;
        end
        if (insert && pred_found && pred_slot == slot_t'(j)) slot_followed[j] <= 1'b1;

        // Take the gap of a departure or of the lookup
        if (released[j]) begin
          slot_behind[j]  <= 1'b0;
          slot_gap_set[j] <= 1'b1;
          slot_moved[j]   <= depart_paced;
        end
        if (lookup_set && lookup_hold[j]) begin
          slot_gap_set[j] <= 1'b1;
          slot_moved[j]   <= 1'b1;
        end

        // Compare with now. A new entry is compared in full from its input, a looked-up entry
        // with its gap as well, and an entry freed by a departure waits a cycle for its new gap.
        if (insert && insert_slot == slot_t'(j)) begin
          slot_passed[j] <= insert_passed;
        end else if (lookup_hold[j]) begin
          slot_passed[j] <= wait_due[j] && (!lookup_set || wait_before_eq(lookup_gap, wait_ahead));
        end else begin
          slot_passed[j] <= !released[j] && wait_due[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < DEPTH; j++) begin
      if (insert && insert_slot == slot_t'(j)) begin
        slot_conn[j]  <= paced_beat.conn;
        slot_gen[j]   <= paced_beat.gen;
        slot_wait[j]  <= paced_beat.due[WAIT_W-1:0];
        slot_pred[j]  <= pred_slot;
        older_than[j] <= slot_valid & ~departing;
      end else if (insert) begin
        older_than[j][insert_slot] <= 1'b0;
      end
      if (released[j]) slot_wait[j] <= released_wait;
      if (lookup_set && lookup_hold[j]) slot_wait[j] <= lookup_wait;
    end
  end

  // Header data, read for the head of the output queue every cycle
  slot_t next_head_slot;

  isz_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         ($bits(tx_paced_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(next_head_slot),
      .rdata(ram_rdata),
      .we   (insert),
      .waddr(insert_slot),
      .wdata(paced_beat)
  );

  // Hold picked entries for the stream
  logic  [OUT_DEPTH-1:0] out_valid;
  slot_t                 out_slot      [OUT_DEPTH];
  wait_t                 out_wait      [OUT_DEPTH];
  logic  [OUT_DEPTH-1:0] out_gap_passed;
  logic  [OUT_DEPTH-1:0] out_gap_now;
  logic  [OUT_DEPTH-1:0] out_moved;
  t1_t                   out_t1        [OUT_DEPTH];
  logic                  pick_gap_passed;
  wait_t                 pick_wait;
  logic                  pick_moved;
  t1_t                   pick_t1;
  wait_t                 wait_now;

  assign wait_now  = now_low[WAIT_W-1:0];
  assign pick_room = !out_valid[OUT_DEPTH-1];
  assign pick_wait = slot_wait[pick_slot];
  assign pick_gap_passed = !slot_gap_set[pick_slot];
  assign pick_moved = slot_moved[pick_slot];

  // Widen the wait time of a picked entry to a full T1. It lies at or before the compare time,
  // and less than 2^(WAIT_W-1) ns before it unless the entry waited that long for the stream.
  assign pick_t1 = now_ahead - t1_t'(wait_t'(wait_ahead - pick_wait));

  always_comb begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      out_gap_now[i] = out_gap_passed[i] || wait_before_eq(out_wait[i], wait_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      if (head_pop) begin
        out_valid[0] <= out_valid[1] || pick;
        out_valid[1] <= out_valid[1] && pick;
      end else if (pick) begin
        out_valid[0] <= 1'b1;
        out_valid[1] <= out_valid[0];
      end
    end
  end

  // Keep a passed gap in a flag while an entry waits for the stream
  always_ff @(posedge clk) begin
    for (int i = 0; i < OUT_DEPTH; i++) out_gap_passed[i] <= out_gap_now[i];
    if (head_pop) begin
      out_slot[0]       <= out_valid[1] ? out_slot[1] : pick_slot;
      out_wait[0]       <= out_valid[1] ? out_wait[1] : pick_wait;
      out_gap_passed[0] <= out_valid[1] ? out_gap_now[1] : pick_gap_passed;
      out_moved[0]      <= out_valid[1] ? out_moved[1] : pick_moved;
      out_t1[0]         <= out_valid[1] ? out_t1[1] : pick_t1;
      out_slot[1]       <= pick_slot;
      out_wait[1]       <= pick_wait;
      out_gap_passed[1] <= pick_gap_passed;
      out_moved[1]      <= pick_moved;
      out_t1[1]         <= pick_t1;
    end else if (pick) begin
      if (!out_valid[0]) begin
        out_slot[0]       <= pick_slot;
        out_wait[0]       <= pick_wait;
        out_gap_passed[0] <= pick_gap_passed;
        out_moved[0]      <= pick_moved;
        out_t1[0]         <= pick_t1;
      end else begin
        out_slot[1]       <= pick_slot;
        out_wait[1]       <= pick_wait;
        out_gap_passed[1] <= pick_gap_passed;
        out_moved[1]      <= pick_moved;
        out_t1[1]         <= pick_t1;
      end
    end
  end

  // Address the RAM with the slot that heads the queue in the next cycle
  always_comb begin
    if (head_pop) next_head_slot = out_valid[1] ? out_slot[1] : pick_slot;
    else next_head_slot = out_valid[0] ? out_slot[0] : pick_slot;
  end

  // Offer the head only once its time and the connection's interval have passed
  assign head_slot  = out_slot[0];
  assign head_ok    = t1_before_eq(ram_rdata.due, now_low) && out_gap_now[0];
  assign head_valid = out_valid[0] && head_ok;

  // Give a header that waited for a late departure ahead of it that departure's pacing time
  // as its T1. The build wrote the earlier time that the decision knew.
  hdr_data_t head_header;

  always_comb begin
    head        = ram_rdata;
    head_header = hdr_data_t'(ram_rdata.data);
    if (out_moved[0] && !t1_before_eq(out_t1[0], ram_rdata.due)) begin
      head_header.t1 = out_t1[0];
      head.data      = beat_t'(head_header);
    end
  end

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
  t1_t    paced_ahead;

  assign paced_ahead = paced_beat.due - now_low;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      same_conn_older[j] = slot_valid[j] && slot_conn[j] == slot_conn[pick_slot] &&
                           slot_gen[j] == slot_gen[pick_slot] && older_than[pick_slot][j];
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_pop |-> out_gap_now[0]);

  a_due_near :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      paced_valid |-> insert_passed || paced_ahead < t1_t'(1 << PACE_AHEAD_W));

  a_pick_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick |-> same_conn_older == '0);

  a_pop_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_pop |-> out_valid[0]);

  a_head_picked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid[0] |-> slot_valid[head_slot] && slot_picked[head_slot]);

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
