// Context store

module isz_ctx_store #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    parameter isz_pkg::seg_mask_t [isz_pkg::NUM_CTX_PORTS-1:0] VIEWS = '1,
    parameter logic [isz_pkg::NUM_CTX_PORTS-1:0] PASS = '0,
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    output logic                                            init_done,
    input  logic               [isz_pkg::NUM_CTX_PORTS-1:0] acq_valid,
    output logic               [isz_pkg::NUM_CTX_PORTS-1:0] acq_ready,
    input  isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] acq_conn,
    output logic [isz_pkg::NUM_CTX_PORTS-1:0][SLOT_W-1:0] acq_slot,
    output logic               [isz_pkg::NUM_CTX_PORTS-1:0] gnt_valid,
    output isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] gnt_conn,
    output logic [isz_pkg::NUM_CTX_PORTS-1:0][SLOT_W-1:0] gnt_slot,
    output isz_pkg::ctx_t      [isz_pkg::NUM_CTX_PORTS-1:0] gnt_ctx,
    input  logic               [isz_pkg::NUM_CTX_PORTS-1:0] rel_valid,
    input  isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] rel_conn,
    input  isz_pkg::seg_mask_t [isz_pkg::NUM_CTX_PORTS-1:0] rel_mask,
    input  isz_pkg::ctx_t      [isz_pkg::NUM_CTX_PORTS-1:0] rel_ctx
);

  localparam int PORTS = isz_pkg::NUM_CTX_PORTS;
  localparam int SLICES = CFG.ctx_slices;
  localparam int SLICE_W = $clog2(SLICES);
  localparam int LINE_W = $clog2(CFG.cache_lines);
  localparam int ROWS = CFG.conns / (CFG.ctx_slices * CFG.ctx_banks);
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  typedef logic [SLICE_W-1:0] slice_t;

  // Choose the ports that write the line RAM straight from their release bus, widest view
  // first, as long as their views are disjoint. The others release into a buffer of their own.
  function automatic int view_width(isz_pkg::seg_mask_t view);
    int width;
    width = 0;
    for (int seg = 0; seg < isz_pkg::NUM_SEGS; seg++) if (view[seg]) width += isz_pkg::seg_width(seg);
    return width;
  endfunction

  function automatic int view_offset(isz_pkg::seg_mask_t view, int seg);
    int offset;
    offset = 0;
    for (int t = 0; t < seg; t++) if (view[t]) offset += isz_pkg::seg_width(t);
    return offset;
  endfunction

  function automatic logic [PORTS-1:0] direct_ports();
    logic [PORTS-1:0] chosen;
    isz_pkg::seg_mask_t taken;
    chosen = '0;
    taken  = '0;
    for (int round = 0; round < PORTS; round++) begin
      int best;
      int best_width;
      best = -1;
      best_width = 0;
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (!chosen[p] && (VIEWS[p] & taken) == '0 && view_width(VIEWS[p]) > best_width) begin
          best = p;
          best_width = view_width(VIEWS[p]);
        end
      end
      if (best >= 0) begin
        chosen[best] = 1'b1;
        taken = taken | VIEWS[best];
      end
    end
    return chosen;
  endfunction

  localparam logic [PORTS-1:0] DIRECT = direct_ports();

  logic               [ ROW_W-1:0]             init_row;
  logic               [       1:0]             init_prime;
  logic                                        init_sweep;

  // Port side
  logic               [ PORTS-1:0]             admit_valid;
  isz_pkg::conn_t     [ PORTS-1:0]             admit_conn;
  logic               [ PORTS-1:0][SLOT_W-1:0] admit_slot;
  logic               [ PORTS-1:0]             admit_take;
  logic               [ PORTS-1:0][LINE_W-1:0] admit_line;
  logic               [ PORTS-1:0]             grant_valid;
  isz_pkg::conn_t     [ PORTS-1:0]             grant_conn;
  logic               [ PORTS-1:0][SLOT_W-1:0] grant_slot;
  logic               [ PORTS-1:0][LINE_W-1:0] grant_line;
  logic               [ PORTS-1:0]             grant_take;
  logic               [ PORTS-1:0][MAX_HELD-1:0] grant_ready;
  logic               [ PORTS-1:0]             drain_valid;
  isz_pkg::conn_t     [ PORTS-1:0]             drain_conn;
  logic               [ PORTS-1:0][SLOT_W-1:0] drain_slot;
  logic               [ PORTS-1:0][LINE_W-1:0] drain_line;
  isz_pkg::seg_mask_t [ PORTS-1:0]             drain_mask;
  logic               [ PORTS-1:0]             drain_take;
  isz_pkg::ctx_t      [ PORTS-1:0]             release_data;
  logic               [ PORTS-1:0]             direct_valid;
  logic               [ PORTS-1:0][LINE_W-1:0] direct_line;
  isz_pkg::seg_mask_t [ PORTS-1:0]             direct_mask;

  // Slice side
  logic               [SLICES-1:0][ PORTS-1:0] admit_here;
  logic               [SLICES-1:0][ PORTS-1:0] grant_here;
  logic               [SLICES-1:0][ PORTS-1:0] drain_here;
  logic               [SLICES-1:0][ PORTS-1:0] direct_here;
  logic               [SLICES-1:0][ PORTS-1:0] slice_admit_take;
  logic               [SLICES-1:0][LINE_W-1:0] slice_admit_line;
  logic               [SLICES-1:0][ PORTS-1:0] slice_grant_take;
  logic [SLICES-1:0][PORTS-1:0][MAX_HELD-1:0] slice_grant_ready;
  logic               [SLICES-1:0][ PORTS-1:0] slice_drain_take;
  logic               [SLICES-1:0][ PORTS-1:0] slice_drain_hold;
  logic               [SLICES-1:0][ PORTS-1:0] slice_drain_done;
  logic               [ PORTS-1:0]             drain_done;
  isz_pkg::ctx_t      [SLICES-1:0]             slice_grant_data;

  // Grant output selects
  logic               [ PORTS-1:0][SLICES-1:0] gnt_from;

  // Zero a line of each slice, then sweep every bank row with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_prime <= 2'd2;
      init_row   <= '0;
      init_done  <= 1'b0;
    end else if (init_prime != 2'd0) begin
      init_prime <= init_prime - 1'b1;
    end else if (!init_done) begin
      init_row <= init_row + 1'b1;
      if (init_row == ROW_W'(ROWS - 1)) init_done <= 1'b1;
    end
  end

  assign init_sweep = !init_done && init_prime == 2'd0;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam int BUFFER_W = DIRECT[p] ? 1 : view_width(VIEWS[p]);

    logic [BUFFER_W-1:0] release_view;

    isz_ctx_port #(
        .CFG     (CFG),
        .MAX_HELD(MAX_HELD),
        .VIEW    (VIEWS[p]),
        .DIRECT  (DIRECT[p]),
        .PASS    (PASS[p])
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_done   (init_done),
        .acq_valid   (acq_valid[p]),
        .acq_ready   (acq_ready[p]),
        .acq_conn    (acq_conn[p]),
        .acq_slot    (acq_slot[p]),
        .rel_valid   (rel_valid[p]),
        .rel_conn    (rel_conn[p]),
        .rel_mask    (rel_mask[p]),
        .rel_ctx     (rel_ctx[p]),
        .admit_valid (admit_valid[p]),
        .admit_conn  (admit_conn[p]),
        .admit_slot  (admit_slot[p]),
        .admit_take  (admit_take[p]),
        .admit_line  (admit_line[p]),
        .grant_valid (grant_valid[p]),
        .grant_conn  (grant_conn[p]),
        .grant_slot  (grant_slot[p]),
        .grant_line  (grant_line[p]),
        .grant_take  (grant_take[p]),
        .grant_ready (grant_ready[p]),
        .drain_valid (drain_valid[p]),
        .drain_conn  (drain_conn[p]),
        .drain_slot  (drain_slot[p]),
        .drain_line  (drain_line[p]),
        .drain_mask  (drain_mask[p]),
        .drain_take  (drain_take[p]),
        .drain_done  (drain_done[p]),
        .release_view(release_view),
        .direct_valid(direct_valid[p]),
        .direct_line (direct_line[p]),
        .direct_mask (direct_mask[p])
    );

    // Give the slices a direct port's release straight from its bus and the others' from their
    // buffers. Bits outside the view are never read, so they carry the bus rather than a
    // constant.
    if (DIRECT[p]) begin : g_bus
      logic unused_buffer;

      assign unused_buffer   = release_view[0];
      assign release_data[p] = rel_ctx[p];
    end else begin : g_buffer
      for (genvar seg = 0; seg < isz_pkg::NUM_SEGS; seg++) begin : g_view
        localparam int LSB = isz_pkg::seg_lsb(seg);
        localparam int WIDTH = isz_pkg::seg_width(seg);

        if (VIEWS[p][seg]) begin : g_kept
          assign release_data[p][LSB+:WIDTH] = release_view[view_offset(VIEWS[p], seg)+:WIDTH];
        end else begin : g_dropped
          assign release_data[p][LSB+:WIDTH] = rel_ctx[p][LSB+:WIDTH];
        end
      end
    end
  end

  // Steer each port's requests to the slice of their connection
  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      for (int p = 0; p < PORTS; p++) begin
        admit_here[s][p] = admit_valid[p] && slice_t'(admit_conn[p]) == slice_t'(s);
        grant_here[s][p] = grant_valid[p] && slice_t'(grant_conn[p]) == slice_t'(s);
        drain_here[s][p] = drain_valid[p] && slice_t'(drain_conn[p]) == slice_t'(s);

        // Keep a port buffer's output for a slice whose write of it is still in progress
        for (int t = 0; t < SLICES; t++) begin
          if (t != s && slice_drain_hold[t][p]) drain_here[s][p] = 1'b0;
        end
        direct_here[s][p] = direct_valid[p] && slice_t'(rel_conn[p]) == slice_t'(s);
      end
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    isz_ctx_slice #(
        .CFG     (CFG),
        .MAX_HELD(MAX_HELD),
        .VIEWS   (VIEWS),
        .DIRECT  (DIRECT)
    ) u_slice (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_clear     (init_prime == 2'd2),
        .init_read      (!init_done && init_prime != 2'd2),
        .init_valid     (init_sweep),
        .init_row       (init_row),
        .admit_valid    (admit_here[s]),
        .admit_conn     (admit_conn),
        .admit_slot     (admit_slot),
        .admit_take     (slice_admit_take[s]),
        .admit_line     (slice_admit_line[s]),
        .grant_valid    (grant_here[s]),
        .grant_slot     (grant_slot),
        .grant_line     (grant_line),
        .grant_take     (slice_grant_take[s]),
        .grant_data     (slice_grant_data[s]),
        .grant_ready    (slice_grant_ready[s]),
        .drain_valid    (drain_here[s]),
        .drain_slot     (drain_slot),
        .drain_line     (drain_line),
        .drain_mask     (drain_mask),
        .drain_take     (slice_drain_take[s]),
        .drain_hold     (slice_drain_hold[s]),
        .drain_done     (slice_drain_done[s]),
        .direct_valid   (direct_here[s]),
        .direct_line    (direct_line),
        .direct_mask    (direct_mask),
        .release_data   (release_data)
    );
  end

  // Route slice answers to ports
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      admit_take[p]  = 1'b0;
      grant_take[p]  = 1'b0;
      grant_ready[p] = '0;
      drain_take[p] = 1'b0;
      drain_done[p] = 1'b0;
      for (int s = 0; s < SLICES; s++) begin
        admit_take[p] = admit_take[p] | slice_admit_take[s][p];
        grant_take[p] = grant_take[p] | slice_grant_take[s][p];
        grant_ready[p] = grant_ready[p] | slice_grant_ready[s][p];
        drain_take[p] = drain_take[p] | slice_drain_take[s][p];
        drain_done[p] = drain_done[p] | slice_drain_done[s][p];
      end
      admit_line[p] = slice_admit_line[slice_t'(admit_conn[p])];
    end
  end

  // Register grants and their slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid <= '0;
      gnt_conn  <= '0;
      gnt_slot  <= '0;
      gnt_from  <= '0;
    end else begin
      gnt_valid <= grant_take;
      for (int p = 0; p < PORTS; p++) begin
        if (grant_take[p]) gnt_conn[p] <= grant_conn[p];
        if (grant_take[p]) gnt_slot[p] <= grant_slot[p];
        for (int s = 0; s < SLICES; s++) gnt_from[p][s] <= slice_grant_take[s][p];
      end
    end
  end

  // Expand each view to its context bits
  function automatic isz_pkg::ctx_t view_bits(isz_pkg::seg_mask_t view);
    logic [isz_pkg::CTX_W-1:0] bits;
    bits = '0;
    for (int seg = 0; seg < isz_pkg::NUM_SEGS; seg++) begin
      if (view[seg]) begin
        bits |= (((isz_pkg::CTX_W)'(1) << isz_pkg::seg_width(seg)) - 1'b1) << isz_pkg::seg_lsb(seg);
      end
    end
    return isz_pkg::ctx_t'(bits);
  endfunction

  function automatic isz_pkg::ctx_t [PORTS-1:0] all_view_bits();
    isz_pkg::ctx_t [PORTS-1:0] bits;
    for (int p = 0; p < PORTS; p++) bits[p] = view_bits(VIEWS[p]);
    return bits;
  endfunction

  localparam isz_pkg::ctx_t [PORTS-1:0] VIEW_BITS = all_view_bits();

  // Grant data comes straight from each slice's line RAM output, to avoid a context-wide
  // register per port. Clients must capture it in the gnt_valid cycle. Segments outside the
  // port's view may carry a write-back read of the same cycle, so they are masked.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      gnt_ctx[p] = '0;
      for (int s = 0; s < SLICES; s++) begin
        gnt_ctx[p] = gnt_ctx[p] | ({isz_pkg::CTX_W{gnt_from[p][s]}} & slice_grant_data[s]);
      end
      gnt_ctx[p] = gnt_ctx[p] & VIEW_BITS[p];
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Track accepted and held connections per port for the checks below
  localparam int ORDER_W = 16;

  logic           [PORTS-1:0][MAX_HELD-1:0]               expect_valid;
  isz_pkg::conn_t [PORTS-1:0][MAX_HELD-1:0]               expect_conn;
  logic           [PORTS-1:0][MAX_HELD-1:0][ORDER_W-1:0]  expect_order;
  logic           [PORTS-1:0][ ORDER_W-1:0]               accept_count;
  logic           [PORTS-1:0][MAX_HELD-1:0] held_valid;
  isz_pkg::conn_t [PORTS-1:0][MAX_HELD-1:0] held_conn;
  logic           [PORTS-1:0]               order_error;
  logic           [PORTS-1:0]               release_error;
  logic           [PORTS-1:0]               holder_error;
  logic           [PORTS-1:0][  SLICES-1:0] grant_sources;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      // A grant is for the slot's own acquire, and no older acquire of the port waits for it,
      // or for any connection on a port that keeps its request order
      order_error[p] = gnt_valid[p] && (!expect_valid[p][gnt_slot[p]]
          || expect_conn[p][gnt_slot[p]] != gnt_conn[p]);
      for (int k = 0; k < MAX_HELD; k++) begin
        if (gnt_valid[p] && expect_valid[p][k] && SLOT_W'(k) != gnt_slot[p]
            && (!PASS[p] || expect_conn[p][k] == gnt_conn[p])
            && $signed(expect_order[p][k] - expect_order[p][gnt_slot[p]]) < 0) begin
          order_error[p] = 1'b1;
        end
      end
      release_error[p] = rel_valid[p];
      for (int k = 0; k < MAX_HELD; k++) begin
        if (held_valid[p][k] && held_conn[p][k] == rel_conn[p]) release_error[p] = 1'b0;
      end
      if (gnt_valid[p] && gnt_conn[p] == rel_conn[p]) release_error[p] = 1'b0;
      for (int s = 0; s < SLICES; s++) grant_sources[p][s] = slice_grant_take[s][p];
      holder_error[p] = 1'b0;
      for (int q = 0; q < PORTS; q++) begin
        for (int k = 0; k < MAX_HELD; k++) begin
          if (gnt_valid[p] && held_valid[q][k] && held_conn[q][k] == gnt_conn[p]) begin
            holder_error[p] = 1'b1;
          end
        end
        if (q != p && gnt_valid[p] && gnt_valid[q] && gnt_conn[q] == gnt_conn[p]) begin
          holder_error[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
      expect_conn  <= '0;
      expect_order <= '0;
      accept_count <= '0;
      held_valid   <= '0;
      held_conn    <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        logic [MAX_HELD-1:0] valid;
        logic placed;

        // Number accepted acquires by slot in request order
        if (gnt_valid[p]) expect_valid[p][gnt_slot[p]] <= 1'b0;
        if (acq_valid[p] && acq_ready[p]) begin
          expect_valid[p][acq_slot[p]] <= 1'b1;
          expect_conn[p][acq_slot[p]]  <= acq_conn[p];
          expect_order[p][acq_slot[p]] <= accept_count[p];
          accept_count[p]              <= accept_count[p] + 1'b1;
        end

        // Drop released locks and add granted ones
        valid = held_valid[p];
        for (int k = 0; k < MAX_HELD; k++) begin
          if (rel_valid[p] && valid[k] && held_conn[p][k] == rel_conn[p]) valid[k] = 1'b0;
        end
        placed = gnt_valid[p] && rel_valid[p] && rel_conn[p] == gnt_conn[p];
        for (int k = 0; k < MAX_HELD; k++) begin
          if (gnt_valid[p] && !placed && !valid[k]) begin
            valid[k] = 1'b1;
            held_conn[p][k] <= gnt_conn[p];
            placed = 1'b1;
          end
        end
        held_valid[p] <= valid;
      end
    end
  end

  // Number admissions, so that a grant can be checked against every older waiting acquire of
  // the same connection. Two admissions of one cycle are in different slices, so they share a
  // number.
  localparam int TICKET_W = 16;

  logic [TICKET_W-1:0] admit_ticket;
  logic [PORTS-1:0][MAX_HELD-1:0] queued_valid;
  logic [PORTS-1:0][MAX_HELD-1:0][TICKET_W-1:0] queued_ticket;
  isz_pkg::conn_t [PORTS-1:0][MAX_HELD-1:0] queued_conn;
  logic [PORTS-1:0] overtake_error;
  logic [PORTS-1:0] unqueued_error;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [TICKET_W-1:0] mine;
      mine = queued_ticket[p][grant_slot[p]];
      unqueued_error[p] = grant_take[p] && !queued_valid[p][grant_slot[p]];
      overtake_error[p] = 1'b0;
      for (int q = 0; q < PORTS; q++) begin
        for (int k = 0; k < MAX_HELD; k++) begin
          if (grant_take[p] && queued_valid[q][k] && queued_conn[q][k] == grant_conn[p]
              && !(q == p && SLOT_W'(k) == grant_slot[p])
              && $signed(queued_ticket[q][k] - mine) < 0) begin
            overtake_error[p] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_ticket  <= '0;
      queued_valid  <= '0;
      queued_ticket <= '0;
      queued_conn   <= '0;
    end else begin
      if (admit_take != '0) admit_ticket <= admit_ticket + 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (grant_take[p]) queued_valid[p][grant_slot[p]] <= 1'b0;
        if (admit_take[p]) begin
          queued_valid[p][admit_slot[p]]  <= 1'b1;
          queued_ticket[p][admit_slot[p]] <= admit_ticket;
          queued_conn[p][admit_slot[p]]   <= admit_conn[p];
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    a_grant_in_admission_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !overtake_error[p]);

    a_grant_of_admitted_acquire :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !unqueued_error[p]);

    a_ready_after_init :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !init_done |-> !acq_ready[p]);

    a_grant_in_request_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !order_error[p]);

    a_release_of_held_lock :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !release_error[p]);

    a_single_holder :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !holder_error[p]);

    a_one_source_per_grant :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant_sources[p]));
  end

`endif

endmodule
