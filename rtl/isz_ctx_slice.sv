// Context store slice

module isz_ctx_slice #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    localparam int PORTS = isz_pkg::NUM_CTX_PORTS,
    localparam int PORT_W = $clog2(PORTS),
    localparam int LINES = CFG.cache_lines,
    localparam int LINE_W = $clog2(LINES),
    localparam int EVICTS = 4,
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1,
    localparam int BANK_W = CFG.ctx_banks > 1 ? $clog2(CFG.ctx_banks) : 1,
    localparam int ROWS = CFG.conns / (CFG.ctx_slices * CFG.ctx_banks),
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             init_clear,
    input logic             init_read,
    input logic             init_valid,
    input logic [ROW_W-1:0] init_row,

    input  logic           [ PORTS-1:0]             admit_valid,
    input  isz_pkg::conn_t [ PORTS-1:0]             admit_conn,
    input  logic           [ PORTS-1:0][SLOT_W-1:0] admit_slot,
    output logic           [ PORTS-1:0]             admit_take,
    output logic           [LINE_W-1:0]             admit_line,

    input  logic          [PORTS-1:0]             grant_valid,
    input  logic          [PORTS-1:0][SLOT_W-1:0] grant_slot,
    input  logic          [PORTS-1:0][LINE_W-1:0] grant_line,
    output logic          [PORTS-1:0]             grant_take,
    output isz_pkg::ctx_t                         grant_data,

    input  logic               [PORTS-1:0]             drain_valid,
    input  logic               [PORTS-1:0][SLOT_W-1:0] drain_slot,
    input  logic               [PORTS-1:0][LINE_W-1:0] drain_line,
    input  isz_pkg::seg_mask_t [PORTS-1:0]             drain_mask,
    output logic               [PORTS-1:0]             drain_take,
    input  isz_pkg::ctx_t      [PORTS-1:0]             release_data
);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    port_t port;
    slot_t slot;
  } waiter_t;

  typedef struct packed {
    line_t              line;
    isz_pkg::conn_t     conn;
    isz_pkg::seg_mask_t mask;
  } evict_t;

  typedef enum logic [1:0] {
    LINE_READY   = 2'd0,
    LINE_MISS    = 2'd1,
    LINE_FILLING = 2'd2
  } line_state_e;

  function automatic bank_t bank_of(isz_pkg::conn_t conn);
    return bank_t'(conn >> $clog2(CFG.ctx_slices));
  endfunction

  function automatic row_t row_of(isz_pkg::conn_t conn);
    return row_t'(conn >> ($clog2(CFG.ctx_slices) + BANK_W));
  endfunction

  // Line tags, locks and waiter lists
  logic               [          LINES-1:0]               line_valid;
  isz_pkg::conn_t     [          LINES-1:0]               line_tag;
  line_state_e        [          LINES-1:0]               line_state;
  isz_pkg::seg_mask_t [          LINES-1:0]               line_dirty;
  logic               [          LINES-1:0]               queue_busy;
  waiter_t            [          LINES-1:0]               queue_head;
  waiter_t            [          LINES-1:0]               queue_tail;
  waiter_t            [          PORTS-1:0][MAX_HELD-1:0] waiter_next;
  logic               [          LINES-1:0]               queue_append;
  logic               [          LINES-1:0]               queue_pop;
  waiter_t                                                pop_next;

  // Admission
  logic               [          PORTS-1:0]               admit_pick;
  logic                                                   admit_go;
  isz_pkg::conn_t                                         pick_conn;
  waiter_t                                                pick_waiter;
  logic               [          LINES-1:0]               hit_vector;
  logic                                                   hit;
  line_t                                                  hit_line;
  logic               [          LINES-1:0]               evictable;
  logic               [          LINES-1:0]               victim_vector;
  line_t                                                  victim_line;
  logic                                                   evict_push;
  evict_t                                                 evict_entry;
  logic                                                   evict_ready;
  logic               [$clog2(EVICTS+1)-1:0]              evict_level;

  // Write-back and fill
  logic                                                   evict_valid;
  evict_t                                                 evict_head;
  logic                                                   evict_pop;
  logic                                                   writeback_needed;
  logic                                                   writeback_go;
  logic                                                   writeback_first;
  logic                                                   read_contention;
  logic                                                   fill_ready;
  logic               [$clog2(LINES+1)-1:0]               fill_level;
  logic                                                   fill_valid;
  line_t                                                  fill_line;
  logic                                                   fill_go;
  isz_pkg::conn_t                                         fill_conn;
  bank_t                                                  fill_bank;
  row_t                                                   fill_row;
  waiter_t                                                fill_owner;
  logic                                                   fill_grant;
  logic                                                   writeback_write_valid;
  bank_t                                                  writeback_write_bank;
  row_t                                                   writeback_write_row;
  isz_pkg::seg_mask_t                                     writeback_write_mask;
  logic                                                   fill_write_valid;
  line_t                                                  fill_write_line;
  isz_pkg::ctx_t                                          fill_data;
  isz_pkg::ctx_t                                          writeback_data;
  logic               [          PORTS-1:0]               grant_fill_take;
  logic               [          PORTS-1:0]               grant_read_take;

  // Grant reads
  logic               [          PORTS-1:0]               grant_request;
  logic               [          PORTS-1:0]               grant_pick;
  logic                                                   grant_read_go;
  line_t                                                  grant_pick_line;
  isz_pkg::seg_mask_t                                     grant_pick_dirty;
  isz_pkg::seg_mask_t [          PORTS-1:0]               port_dirty;
  logic               [          PORTS-1:0]               port_conflict;
  logic               [          LINES-1:0]               line_conflict;
  logic                                                   pick_conflict;

  // Release drains
  logic               [          PORTS-1:0]               drain_pick;
  logic                                                   drain_go;
  logic                                                   drain_write_valid;
  port_t                                                  drain_write_port;
  logic               [          PORTS-1:0]               drain_write_pick;
  isz_pkg::ctx_t                                          drain_write_data;

  // Line RAM dirty-copy access, shared with the init sweep
  logic                                                   line_write_valid;
  line_t                                                  line_write_line;
  isz_pkg::seg_mask_t                                     line_write_mask;
  logic                                                   line_read_valid;
  line_t                                                  line_read_line;
  isz_pkg::seg_mask_t                                     line_read_mask;
  slot_t                                                  drain_write_slot;
  line_t                                                  drain_write_line;
  isz_pkg::seg_mask_t                                     drain_write_mask;

  // Pick one acquire, round-robin among ports
  isz_rr_arb #(
      .N(PORTS)
  ) u_admit_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (admit_valid),
      .gnt    (admit_pick),
      .advance(admit_go)
  );

  always_comb begin
    pick_conn   = '0;
    pick_waiter = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (admit_pick[p]) begin
        pick_conn        = pick_conn | admit_conn[p];
        pick_waiter.port = pick_waiter.port | port_t'(p);
        pick_waiter.slot = pick_waiter.slot | admit_slot[p];
      end
    end
  end

  // Look up the tags
  always_comb begin
    hit_line = '0;
    for (int i = 0; i < LINES; i++) begin
      hit_vector[i] = line_valid[i] && line_tag[i] == pick_conn;
      if (hit_vector[i]) hit_line = hit_line | line_t'(i);
    end
    hit = hit_vector != '0;
  end

  // Choose the victim among idle lines
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      evictable[i] = !line_valid[i] || (line_state[i] == LINE_READY && !queue_busy[i]);
    end
  end

  isz_ctx_lru #(
      .LINES(LINES)
  ) u_lru (
      .clk        (clk),
      .rst_n      (rst_n),
      .touch_valid(admit_go),
      .touch_line (admit_line),
      .candidate  (evictable),
      .victim     (victim_vector)
  );

  always_comb begin
    victim_line = '0;
    for (int i = 0; i < LINES; i++) begin
      if (victim_vector[i]) victim_line = victim_line | line_t'(i);
    end
  end

  // Admit a hit, or a miss that has a victim
  assign admit_go = admit_pick != '0 && (hit || (victim_vector != '0 && evict_ready));
  assign admit_take = admit_go ? admit_pick : '0;
  assign admit_line = hit ? hit_line : victim_line;

  assign evict_push = admit_go && !hit;
  assign evict_entry = '{
          line: victim_line,
          conn: line_tag[victim_line],
          mask: line_valid[victim_line] ? line_dirty[victim_line] : '0
      };

  // A few queued misses are enough to keep the banks busy, and admission stalls beyond them
  isz_fifo #(
      .T    (evict_t),
      .DEPTH(EVICTS)
  ) u_evict_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(evict_push),
      .s_ready(evict_ready),
      .s_data (evict_entry),
      .m_valid(evict_valid),
      .m_ready(evict_pop),
      .m_data (evict_head),
      .level  (evict_level)
  );

  // Offer grant reads for owners of ready lines
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      line_conflict[i] = (line_dirty[i] & evict_head.mask) != '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      line_t line;
      line = grant_line[p];
      grant_request[p] = grant_valid[p] && line_state[line] == LINE_READY && queue_busy[line]
          && queue_head[line] == {port_t'(p), grant_slot[p]};
      port_dirty[p] = line_dirty[line];
      port_conflict[p] = writeback_needed && line_conflict[line];
    end
  end

  isz_rr_arb #(
      .N(PORTS)
  ) u_grant_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (grant_request),
      .gnt    (grant_pick),
      .advance(grant_read_go)
  );

  always_comb begin
    grant_pick_line  = '0;
    grant_pick_dirty = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (grant_pick[p]) begin
        grant_pick_line  = grant_pick_line | grant_line[p];
        grant_pick_dirty = grant_pick_dirty | port_dirty[p];
      end
    end
    pick_conflict = (grant_pick & port_conflict) != '0;
  end

  // Share the dirty copy's read port between grants and write-backs, taking turns when a
  // waiting grant needs a segment that the write-back reads. The write-back looks at every
  // waiting grant rather than the arbiter's pick to keep the pick off its path. A grant
  // straight from a fill goes first, because the slice has one grant data bus.
  assign writeback_needed = evict_valid && evict_head.mask != '0;
  assign read_contention = (grant_request & port_conflict) != '0;
  assign writeback_go = writeback_needed && fill_ready && (writeback_first || !read_contention);
  assign grant_read_go = grant_pick != '0 && !fill_grant && !(writeback_go && pick_conflict);
  assign evict_pop = evict_valid && fill_ready && (writeback_go || !writeback_needed);
  assign grant_read_take = grant_read_go ? grant_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writeback_first <= 1'b0;
    else if (read_contention) writeback_first <= !writeback_first;
  end

  // Write the victim back one cycle after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_write_valid <= 1'b0;
      writeback_write_bank  <= '0;
      writeback_write_row   <= '0;
      writeback_write_mask  <= '0;
    end else begin
      writeback_write_valid <= writeback_go;
      writeback_write_bank  <= bank_of(evict_head.conn);
      writeback_write_row   <= row_of(evict_head.conn);
      writeback_write_mask  <= evict_head.mask;
    end
  end

  isz_fifo #(
      .T    (line_t),
      .DEPTH(LINES)
  ) u_fill_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(evict_pop),
      .s_ready(fill_ready),
      .s_data (evict_head.line),
      .m_valid(fill_valid),
      .m_ready(fill_go),
      .m_data (fill_line),
      .level  (fill_level)
  );

  // Fill when the bank is not taking a write-back
  assign fill_conn = line_tag[fill_line];
  assign fill_bank = bank_of(fill_conn);
  assign fill_row = row_of(fill_conn);
  assign fill_go = fill_valid && !(writeback_write_valid && writeback_write_bank == fill_bank);

  // Grant straight from the bank when the owner is next in its port order
  assign fill_owner = queue_head[fill_line];
  assign fill_grant = fill_go && grant_valid[fill_owner.port]
      && grant_slot[fill_owner.port] == fill_owner.slot;

  always_comb begin
    grant_fill_take = '0;
    if (fill_grant) grant_fill_take[fill_owner.port] = 1'b1;
  end

  assign grant_take = grant_read_take | grant_fill_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_write_valid <= 1'b0;
      fill_write_line  <= '0;
    end else begin
      fill_write_valid <= fill_go;
      fill_write_line  <= fill_line;
    end
  end

  // Drain one release per cycle, round robin. Releases of lines with waiters get no priority,
  // because that starved the other releases under a hot connection's traffic.
  isz_rr_arb #(
      .N(PORTS)
  ) u_drain_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drain_valid),
      .gnt    (drain_pick),
      .advance(drain_go)
  );

  assign drain_go   = drain_pick != '0;
  assign drain_take = drain_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_write_valid <= 1'b0;
      drain_write_pick  <= '0;
      drain_write_port  <= '0;
      drain_write_slot  <= '0;
      drain_write_line  <= '0;
      drain_write_mask  <= '0;
    end else begin
      drain_write_valid <= drain_go;
      drain_write_pick  <= drain_pick;
      drain_write_port  <= '0;
      drain_write_slot  <= '0;
      drain_write_line  <= '0;
      drain_write_mask  <= '0;
      for (int p = 0; p < PORTS; p++) begin
        if (drain_pick[p]) begin
          drain_write_port <= port_t'(p);
          drain_write_slot <= drain_slot[p];
          drain_write_line <= drain_line[p];
          drain_write_mask <= drain_mask[p];
        end
      end
    end
  end

  // Select the drained port's buffer with its one-hot pick, which costs fewer gates than an
  // indexed read on a bus this wide
  always_comb begin
    drain_write_data = '0;
    for (int p = 0; p < PORTS; p++) begin
      drain_write_data = drain_write_data | ({isz_pkg::CTX_W{drain_write_pick[p]}} & release_data[p]);
    end
  end

  // Update tags, states and dirty bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      line_tag   <= '0;
      line_state <= {LINES{LINE_READY}};
      line_dirty <= '0;
    end else begin
      if (evict_push) begin
        line_valid[victim_line] <= 1'b1;
        line_tag[victim_line]   <= pick_conn;
        line_state[victim_line] <= LINE_MISS;
        line_dirty[victim_line] <= '0;
      end
      if (fill_go) line_state[fill_line] <= LINE_FILLING;

      // Keep a line from grant reads in the cycle of its fill write, because a read in that
      // cycle would return the old data.
      if (fill_write_valid) line_state[fill_write_line] <= LINE_READY;
      if (drain_write_valid) begin
        line_dirty[drain_write_line] <= line_dirty[drain_write_line] | drain_write_mask;
      end
    end
  end

  // Append admitted acquires and pop drained owners. The owner leaves only in the cycle its
  // release is written, so the next owner's grant read comes a cycle later and sees it.
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      queue_append[i] = admit_go && admit_line == line_t'(i);
      queue_pop[i] = drain_write_valid && drain_write_line == line_t'(i);
    end
  end

  // Only the drained line pops, so look up its next waiter once
  assign pop_next = waiter_next[queue_head[drain_write_line].port][queue_head[drain_write_line].slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_busy  <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      waiter_next <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (queue_pop[i] && queue_head[i] == queue_tail[i]) begin
          queue_busy[i] <= queue_append[i];
          queue_head[i] <= pick_waiter;
          queue_tail[i] <= pick_waiter;
        end else begin
          if (queue_pop[i]) queue_head[i] <= pop_next;
          if (queue_append[i] && !queue_busy[i]) begin
            queue_busy[i] <= 1'b1;
            queue_head[i] <= pick_waiter;
            queue_tail[i] <= pick_waiter;
          end else if (queue_append[i]) begin
            waiter_next[queue_tail[i].port][queue_tail[i].slot] <= pick_waiter;
            queue_tail[i] <= pick_waiter;
          end
        end
      end
    end
  end

  // Write zeros to line 0 of the dirty copy, then read it for the whole sweep, so the banks are
  // cleared from the line RAM's output and their write data needs no gate. The drain data is
  // zero then, because no port has drained since reset.
  assign line_write_valid = drain_write_valid || init_clear;
  assign line_write_line  = init_clear ? '0 : drain_write_line;
  assign line_write_mask  = init_clear ? '1 : drain_write_mask;
  assign line_read_valid  = writeback_go || init_read;
  assign line_read_line   = init_read ? '0 : evict_head.line;
  assign line_read_mask   = init_read ? '1 : evict_head.mask;

  isz_ctx_line_ram #(
      .LINES(LINES)
  ) u_line_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_valid     (fill_write_valid),
      .fill_line      (fill_write_line),
      .fill_data      (fill_data),
      .release_valid  (line_write_valid),
      .release_line   (line_write_line),
      .release_mask   (line_write_mask),
      .release_data   (drain_write_data),
      .grant_valid    (grant_read_go),
      .grant_line     (grant_pick_line),
      .grant_dirty    (grant_pick_dirty),
      .grant_fill     (fill_grant),
      .grant_data     (grant_data),
      .writeback_valid(line_read_valid),
      .writeback_line (line_read_line),
      .writeback_mask (line_read_mask),
      .writeback_data (writeback_data)
  );

  isz_ctx_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (init_valid),
      .init_row       (init_row),
      .writeback_valid(writeback_write_valid),
      .writeback_bank (writeback_write_bank),
      .writeback_row  (writeback_write_row),
      .writeback_mask (writeback_write_mask),
      .writeback_data (writeback_data),
      .fill_valid     (fill_go),
      .fill_bank      (fill_bank),
      .fill_row       (fill_row),
      .fill_data      (fill_data)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Count waiters per line for the queue checks
  logic [LINES-1:0][PORT_W+SLOT_W:0] waiter_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiter_count <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        waiter_count[i] <= waiter_count[i]
            + (PORT_W + SLOT_W + 1)'(queue_append[i]) - (PORT_W + SLOT_W + 1)'(queue_pop[i]);
      end
    end
  end

  for (genvar i = 0; i < LINES; i++) begin : g_line_check
    a_queue_busy_matches_count :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_busy[i] == (waiter_count[i] != 0));

    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(waiter_count[i]) <= PORTS * MAX_HELD);

    a_queue_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_pop[i] |-> queue_busy[i]);

    a_pending_line_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        line_state[i] != LINE_READY |-> line_valid[i] && queue_busy[i]);
  end

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      init_clear || init_read |-> !drain_write_valid && !writeback_go && drain_write_pick == '0);

  a_hit_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(hit_vector));

  a_drain_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain_write_valid |-> queue_head[drain_write_line] == {drain_write_port, drain_write_slot});

  a_owner_port_exists :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_go |-> 32'(fill_owner.port) < PORTS);

  a_one_grant_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant_take));

  a_evict_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) evict_push |-> evict_ready);

  a_fill_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) evict_pop |-> fill_ready);

  a_misses_fit_in_cache :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(evict_level) + 32'(fill_level) <= LINES);

  a_fill_of_missing_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid |-> line_state[fill_line] == LINE_MISS);
`endif

endmodule
