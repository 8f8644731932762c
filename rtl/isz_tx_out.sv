// Transmit output buffers

module isz_tx_out (
    input  logic                          clk,
    input  logic                          rst_n,
    // The release buffer and the residence stamp work on the low 32 bits of now
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::time_t                now,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          can_reserve_ack,
    output logic                          can_reserve_data,
    input  logic                          reserve_valid,
    input  logic                          reserve_ack,
    input  logic                          direct_valid,
    input  isz_tx_pkg::tx_beat_t          direct_beat,
    input  logic                          paced_valid,
    input  isz_tx_pkg::tx_paced_t         paced_beat,
    input  logic                          settle_valid,
    input  logic                  [  1:0] settle_direct,
    input  logic                          settle_release,
    input  logic                          settle_arm,
    input  logic                          arm_push,
    input  isz_pkg::arm_t                 arm_entry,
    output logic                          arm_valid,
    input  logic                          arm_ready,
    output isz_pkg::arm_t                 arm,
    output logic                          tx_tvalid,
    input  logic                          tx_tready,
    output logic                  [255:0] tx_tdata,
    output logic                          tx_tlast,
    output logic                  [ 63:0] tx_tuser,
    output logic                          depart_valid,
    output isz_pkg::conn_t                depart_conn,
    output isz_pkg::gen_t                 depart_gen,
    output isz_pkg::t1_t                  depart_earliest,
    output logic                          depart_last,
    output isz_pkg::conn_t                gap_conn,
    input  isz_tx_pkg::depart_t           gap,
    input  isz_pkg::conn_t                hold_conn,
    input  isz_pkg::gen_t                 hold_gen,
    output logic                          hold_found,
    // Set-up is read by the order check only
    // verilator lint_off UNUSEDSIGNAL
    input  logic                          setup_valid,
    input  isz_pkg::conn_t                setup_conn
    // verilator lint_on UNUSEDSIGNAL
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  // Give the direct queue one more place for the beat that waits as the stream's spare. The
  // RAM queues are sized to a power of two, so a pointer is in range from the first clock edge,
  // and the reservations keep their use to the limits below.
  localparam int DIRECT_SPACE = 2 ** $clog2(DIRECT_DEPTH + 1);
  localparam int DIRECT_W = $clog2(DIRECT_SPACE + 1);
  localparam int RELEASE_W = $clog2(RELEASE_DEPTH + 1);
  // Leave room past the events in flight for arms that wait on the timer wheel. The wheel takes
  // arms only between its own steps, and a full queue stalls every data reservation.
  localparam int ARM_SPARE = 8;
  localparam int ARM_DEPTH = isz_tx_pkg::EVENTS + ARM_SPARE;
  localparam int ARM_SPACE = 2 ** $clog2(ARM_DEPTH);
  localparam int ARM_W = $clog2(ARM_SPACE + 1);
  localparam int COUNT_W = 8;

  // Direct queue and release buffer
  logic                      direct_ready;
  logic                      direct_head_valid;
  tx_beat_t                  direct_head;
  logic      [ DIRECT_W-1:0] direct_level;
  logic                      direct_pop;
  logic                      direct_take;
  logic                      release_ready;
  logic                      release_head_valid;
  // The interval and generation of release_head are used inside the release buffer only
  // verilator lint_off UNUSEDSIGNAL
  tx_paced_t                 release_head;
  // verilator lint_on UNUSEDSIGNAL
  logic      [RELEASE_W-1:0] release_level;
  logic                      release_pop;

  isz_fifo_ram #(
      .T             (tx_beat_t),
      .DEPTH         (DIRECT_SPACE),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_direct (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(direct_valid),
      .s_ready(direct_ready),
      .s_data (direct_beat),
      .m_valid(direct_head_valid),
      .m_ready(direct_pop),
      .m_data (direct_head),
      .level  (direct_level)
  );

  isz_tx_release u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_low        (now[T1_W-1:0]),
      .paced_valid    (paced_valid),
      .paced_ready    (release_ready),
      .paced_beat     (paced_beat),
      .level          (release_level),
      .head_valid     (release_head_valid),
      .head_pop       (release_pop),
      .head           (release_head),
      .depart_valid   (depart_valid),
      .depart_conn    (depart_conn),
      .depart_gen     (depart_gen),
      .depart_earliest(depart_earliest),
      .depart_last    (depart_last),
      .gap_conn       (gap_conn),
      .gap            (gap),
      .hold_conn      (hold_conn),
      .hold_gen       (hold_gen),
      .hold_found     (hold_found)
  );

  // Timer requests
  logic             arm_room;
  logic [ARM_W-1:0] arm_level;

  isz_fifo_ram #(
      .T             (arm_t),
      .DEPTH         (ARM_SPACE),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(arm_push),
      .s_ready(arm_room),
      .s_data (arm_entry),
      .m_valid(arm_valid),
      .m_ready(arm_ready),
      .m_data (arm),
      .level  (arm_level)
  );

  // Count promised slots
  logic [COUNT_W-1:0] direct_promised;
  logic [COUNT_W-1:0] release_promised;
  logic [COUNT_W-1:0] arm_promised;
  logic [COUNT_W-1:0] direct_used;
  logic [COUNT_W-1:0] release_used;
  logic [COUNT_W-1:0] arm_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_promised  <= '0;
      release_promised <= '0;
      arm_promised     <= '0;
    end else begin
      direct_promised <= direct_promised
          + (reserve_valid ? (reserve_ack ? COUNT_W'(2) : COUNT_W'(1)) : '0)
          - COUNT_W'(direct_valid)
          - (settle_valid ? COUNT_W'(settle_direct) : '0);
      release_promised <= release_promised
          + COUNT_W'(reserve_valid && !reserve_ack)
          - COUNT_W'(paced_valid)
          - COUNT_W'(settle_valid && settle_release);
      arm_promised <= arm_promised
          + COUNT_W'(reserve_valid && !reserve_ack)
          - COUNT_W'(arm_push)
          - COUNT_W'(settle_valid && settle_arm);
    end
  end

  // Hold ACK-class events after a stalled cycle, so an ACK is built only a few cycles before it
  // goes on the stream. The stall is registered to keep tx_tready off the event path.
  logic stream_stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stream_stalled <= 1'b0;
    else stream_stalled <= tx_tvalid && !tx_tready;
  end

  // Count the stream's spare as gone from the direct queue
  logic spare_valid;

  assign direct_used = COUNT_W'(direct_level) - COUNT_W'(spare_valid) + direct_promised;
  assign release_used = COUNT_W'(release_level) + release_promised;
  assign can_reserve_ack = direct_used + COUNT_W'(2) <= COUNT_W'(DIRECT_DEPTH) && !stream_stalled;
  assign arm_used = COUNT_W'(arm_level) + arm_promised;
  assign can_reserve_data = direct_used + COUNT_W'(1) <= COUNT_W'(DIRECT_DEPTH) &&
                            release_used + COUNT_W'(1) <= COUNT_W'(RELEASE_DEPTH) &&
                            arm_used + COUNT_W'(1) <= COUNT_W'(ARM_DEPTH);

  // Stamp the residence of a BACK or EACK header as it is loaded. The build stage leaves the
  // echoed receive time in the residence field.
  logic     direct_first;
  hdr_ack_t direct_ack;
  tx_beat_t direct_stamped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) direct_first <= 1'b1;
    else if (direct_pop) direct_first <= direct_head.last;
  end

  always_comb begin
    direct_ack     = hdr_ack_t'(direct_head.data);
    direct_stamped = direct_head;
    if (direct_first && (direct_ack.ptype == PT_BACK || direct_ack.ptype == PT_EACK)) begin
      direct_ack.residence = now[T1_W-1:0] - direct_ack.residence;
      direct_stamped.data  = beat_t'(direct_ack);
    end
  end

  // Note the connection of every data header in the direct queue. A connection's next header goes
  // to the release buffer when it becomes paced, so it could pass one that waits here behind a
  // stalled stream. No header of a connection enters the direct queue while one of its
  // generation waits in the release buffer, so every match of that generation is older. A match
  // of a later generation holds the release head only until the direct queue passes it.
  localparam int DIRECT_PTR_W = $clog2(DIRECT_SPACE);

  logic     [DIRECT_SPACE-1:0] direct_data;
  conn_t                       direct_conn   [DIRECT_SPACE];
  logic     [DIRECT_PTR_W-1:0] direct_wr;
  logic     [DIRECT_PTR_W-1:0] direct_rd;
  logic                        direct_beat_first;
  // Only the type and the source connection of direct_header are read
  // verilator lint_off UNUSEDSIGNAL
  hdr_data_t                   direct_header;
  // verilator lint_on UNUSEDSIGNAL
  logic     [DIRECT_SPACE-1:0] direct_same;
  logic                        release_behind;

  assign direct_header = hdr_data_t'(direct_beat.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_data       <= '0;
      direct_wr         <= '0;
      direct_rd         <= '0;
      direct_beat_first <= 1'b1;
    end else begin
      if (direct_pop) begin
        direct_data[direct_rd] <= 1'b0;
        direct_rd              <= direct_rd + 1'b1;
      end
      if (direct_valid) begin
        direct_data[direct_wr] <= direct_beat_first &&
            direct_header.ptype inside {PT_PUSH, PT_PULL_REQ, PT_PULL_DATA, PT_RESYNC};
        direct_wr              <= direct_wr + 1'b1;
        direct_beat_first      <= direct_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (direct_valid) direct_conn[direct_wr] <= conn_t'(direct_header.src_conn);
  end

  always_comb begin
    for (int i = 0; i < DIRECT_SPACE; i++) begin
      direct_same[i] = direct_data[i] && direct_conn[i] == release_head.conn;
    end
  end

  assign release_behind = |direct_same;

  // Pick due paced headers first, never inside a two-beat packet
  logic     in_packet;
  logic     release_due;
  logic     pick_release;
  logic     out_valid;
  logic     out_ready;
  logic     out_push;
  logic     out_load;
  tx_beat_t out_beat;
  tx_beat_t stream_beat;

  // Take a paced header only when it goes on the stream in the next cycle,
  // because its departure is counted from the pop.
  assign release_due = release_head_valid && !release_behind && (!tx_tvalid || tx_tready);
  assign pick_release = !in_packet && release_due;
  assign out_valid = pick_release || direct_head_valid;
  assign release_pop = pick_release && out_ready;
  assign direct_take = !pick_release && direct_head_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (direct_take) in_packet <= !direct_head.last;
  end

  // Stream register with one spare. A direct beat taken while the stream stalls stays at the
  // head of the direct queue as the spare, so its data is held there and not copied.
  assign out_push = out_valid && out_ready;
  assign out_load = !tx_tvalid || tx_tready;
  assign out_beat = release_pop ?
      '{data: release_head.data, last: 1'b1, user: release_head.user}
      : direct_stamped;
  assign direct_pop = out_load && (spare_valid || direct_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tvalid   <= 1'b0;
      spare_valid <= 1'b0;
      out_ready   <= 1'b0;
    end else begin
      if (out_load) tx_tvalid <= spare_valid || out_push;
      spare_valid <= !out_load && (spare_valid || out_push);
      out_ready   <= !(!out_load && (spare_valid || out_push));
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (spare_valid || out_push)) stream_beat <= out_beat;
  end

  assign tx_tdata = stream_beat.data;
  assign tx_tlast = stream_beat.last;
  assign tx_tuser = stream_beat.user;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_direct_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      direct_valid |-> direct_ready);

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      paced_valid |-> release_ready);

  a_arm_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arm_push |-> arm_room);

  a_arm_promise_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_used <= COUNT_W'(ARM_DEPTH));

  a_direct_promise_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      direct_used <= COUNT_W'(DIRECT_DEPTH));

  a_release_promise_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_used <= COUNT_W'(RELEASE_DEPTH));

  a_paced_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_pop |-> t1_before_eq(
      release_head.due, now[T1_W-1:0]
  ));

  // Time each ACK-class header from its build, a cycle before its push, to its load in counted
  // cycles, leaving out stalls and paced headers. Beats leave the direct queue in order, so a
  // ring of stamps follows it.
  localparam int BOUND_CYCLES = 7;

  logic     [            31:0] counted;
  logic     [            31:0] counted_last;
  logic     [            31:0] push_stamp   [DIRECT_SPACE];
  logic     [DIRECT_SPACE-1:0] push_ack;
  int                          push_index;
  int                          pop_index;
  logic                        push_first;
  // Only the type of a pushed header is read
  // verilator lint_off UNUSEDSIGNAL
  hdr_ack_t                    push_header;
  // verilator lint_on UNUSEDSIGNAL
  logic                        pop_late;

  assign push_header = hdr_ack_t'(direct_beat.data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted      <= '0;
      counted_last <= '0;
      push_index   <= 0;
      pop_index    <= 0;
      push_first   <= 1'b1;
    end else begin
      if (!(tx_tvalid && !tx_tready) && !release_pop) counted <= counted + 1'b1;
      counted_last <= counted;
      if (direct_valid) begin
        push_stamp[push_index] <= counted_last;
        push_ack[push_index] <= push_first && push_header.ptype inside {PT_NACK, PT_NACK_QUERY,
                                                                        PT_BACK, PT_EACK};
        push_index <= (push_index + 1) % DIRECT_SPACE;
        push_first <= direct_beat.last;
      end
      if (direct_pop) pop_index <= (pop_index + 1) % DIRECT_SPACE;
    end
  end

  assign pop_late = push_ack[pop_index] && counted - push_stamp[pop_index] > BOUND_CYCLES;

  a_ack_offered_soon :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) direct_pop |-> !pop_late);

  a_ack_not_after_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reserve_valid && reserve_ack |-> !stream_stalled);

  a_first_beat_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !spare_valid |-> direct_first == !in_packet);

  a_spare_is_direct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      spare_valid |-> direct_head_valid && !out_ready);

  a_spare_from_direct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_push && !out_load |-> direct_take);

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tlast
  ));

  // Follow the data headers of each connection and window in the order they are built, which
  // is the order of their pushes here, and check that they go on the stream in that order.
  // A header is named by its type, PSN, RSN and attempt, because the release buffer rewrites T1.
  // Every set-up of a connection starts a new epoch, and a header need only follow the earlier
  // headers of its own epoch, because a new generation is not held behind an old one.
  localparam int ORDER_KEYS = 2 * (1 << CONN_W);

  typedef logic [$clog2(ORDER_KEYS)-1:0] order_key_t;
  typedef logic [63:0] order_name_t;

  // Each name reads a few fields of the header
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic is_data(beat_t beat);
    hdr_data_t header;
    header = hdr_data_t'(beat);
    return header.ptype inside {PT_PUSH, PT_PULL_REQ, PT_PULL_DATA, PT_RESYNC};
  endfunction

  function automatic order_key_t order_key(beat_t beat);
    hdr_data_t header;
    header = hdr_data_t'(beat);
    return {header.src_conn[CONN_W-1:0], header.req_window};
  endfunction

  function automatic conn_t order_conn(beat_t beat);
    hdr_data_t header;
    header = hdr_data_t'(beat);
    return header.src_conn[CONN_W-1:0];
  endfunction

  function automatic order_name_t order_name(beat_t beat);
    hdr_data_t header;
    header = hdr_data_t'(beat);
    return order_name_t'({header.ptype, header.retry, header.attempt, header.psn, header.rsn});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  order_name_t built_order[ORDER_KEYS][$];
  int unsigned built_epoch[ORDER_KEYS][$];
  int unsigned conn_epoch [1 << CONN_W];
  beat_t       built_beat;
  beat_t       leave_beat;
  logic        built_valid;
  logic        leave_valid;
  logic        leave_in_order;
  int          leave_index;

  assign built_valid = (direct_valid && push_first && is_data(direct_beat.data)) || paced_valid;
  assign built_beat  = paced_valid ? paced_beat.data : direct_beat.data;
  assign leave_valid = out_push && (release_pop || !in_packet) && is_data(out_beat.data);
  assign leave_beat  = out_beat.data;

  // Find the leaving header among the first headers of each epoch
  function automatic int first_of_epoch(order_key_t key, order_name_t name);
    logic seen;
    for (int k = 0; k < built_order[key].size(); k++) begin
      seen = 1'b0;
      for (int i = 0; i < k; i++) seen = seen || built_epoch[key][i] == built_epoch[key][k];
      if (!seen && built_order[key][k] == name) return k;
    end
    return -1;
  endfunction

  always_comb begin
    leave_index    = -1;
    leave_in_order = 1'b1;
    if (leave_valid) begin
      leave_index    = first_of_epoch(order_key(leave_beat), order_name(leave_beat));
      leave_in_order = leave_index >= 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < ORDER_KEYS; k++) begin
        built_order[k].delete();
        built_epoch[k].delete();
      end
      for (int c = 0; c < (1 << CONN_W); c++) conn_epoch[c] <= 0;
    end else begin
      if (leave_valid && leave_in_order) begin
        built_order[order_key(leave_beat)].delete(leave_index);
        built_epoch[order_key(leave_beat)].delete(leave_index);
      end
      if (built_valid) begin
        built_order[order_key(built_beat)].push_back(order_name(built_beat));
        built_epoch[order_key(built_beat)].push_back(conn_epoch[order_conn(built_beat)]);
      end
      if (setup_valid) conn_epoch[setup_conn] <= conn_epoch[setup_conn] + 1;
    end
  end

  a_connection_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) leave_in_order);
`endif

endmodule
