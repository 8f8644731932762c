// Context store slice

module isz_ctx_slice #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int MAX_HELD = 4,
    parameter isz_pkg::seg_mask_t [isz_pkg::NUM_CTX_PORTS-1:0] VIEWS = '1,
    parameter logic [isz_pkg::NUM_CTX_PORTS-1:0] DIRECT = '0,
    localparam int PORTS = isz_pkg::NUM_CTX_PORTS,
    localparam int PORT_W = $clog2(PORTS),
    localparam int SEGS = isz_pkg::NUM_SEGS,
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
    output logic          [PORTS-1:0][MAX_HELD-1:0] grant_ready,

    input  logic               [PORTS-1:0]             drain_valid,
    input  logic               [PORTS-1:0][SLOT_W-1:0] drain_slot,
    input  logic               [PORTS-1:0][LINE_W-1:0] drain_line,
    input  isz_pkg::seg_mask_t [PORTS-1:0]             drain_mask,
    output logic               [PORTS-1:0]             drain_take,
    output logic               [PORTS-1:0]             drain_hold,
    output logic               [PORTS-1:0]             drain_done,

    input logic               [PORTS-1:0]             direct_valid,
    input logic               [PORTS-1:0][LINE_W-1:0] direct_line,
    input isz_pkg::seg_mask_t [PORTS-1:0]             direct_mask,

    input isz_pkg::ctx_t [PORTS-1:0] release_data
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

  // Direct port that owns each segment's write port, if any
  function automatic logic [SEGS-1:0][PORTS-1:0] direct_owners();
    logic [SEGS-1:0][PORTS-1:0] owners;
    owners = '0;
    for (int s = 0; s < SEGS; s++) begin
      for (int p = 0; p < PORTS; p++) owners[s][p] = DIRECT[p] && VIEWS[p][s];
    end
    return owners;
  endfunction

  localparam logic [SEGS-1:0][PORTS-1:0] OWNER = direct_owners();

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
  waiter_t            [          LINES-1:0]               pop_next;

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
  logic                                                   fill_candidate;
  line_t                                                  fill_line_next;
  logic                                                   fill_pop;
  logic                                                   fill_push;
  logic                                                   fill_possible;
  isz_pkg::conn_t                                         fill_conn;
  bank_t                                                  fill_bank;
  row_t                                                   fill_row;
  isz_pkg::ctx_t                                          fill_data;
  logic                                                   fill_write_valid;
  line_t                                                  fill_write_line;
  logic                                                   writeback_write_valid;
  bank_t                                                  writeback_write_bank;
  row_t                                                   writeback_write_row;
  isz_pkg::seg_mask_t                                     writeback_write_mask;

  // Grant reads
  logic               [          PORTS-1:0]               grant_request;
  logic               [          PORTS-1:0]               grant_pick;
  logic                                                   grant_read_go;
  line_t                                                  grant_pick_line;
  isz_pkg::seg_mask_t                                     grant_pick_view;
  isz_pkg::seg_mask_t                                     grant_pick_dirty;
  isz_pkg::seg_mask_t [          PORTS-1:0]               port_dirty;
  logic               [          PORTS-1:0]               port_conflict;
  logic                                                   pick_conflict;

  // Release writes: one drain at a time, behind the direct releases
  logic               [          PORTS-1:0]               drain_pick;
  logic                                                   drain_go;
  logic                                                   write_valid;
  line_t                                                  write_line;
  isz_pkg::seg_mask_t                                     write_mask;
  logic               [          PORTS-1:0]               write_pick;
  port_t                                                  write_port;
  slot_t                                                  write_slot;
  logic                                                   write_stalled;
  isz_pkg::seg_mask_t                                     direct_write;
  isz_pkg::seg_mask_t                                     op_write;
  logic                                                   write_done;
  logic                                                   write_free;
  logic               [           SEGS-1:0]               release_enable;
  logic               [           SEGS-1:0][LINE_W-1:0]   release_line;
  logic               [           SEGS-1:0][ PORTS-1:0]   release_port;
  logic                                                   line_read_valid;
  line_t                                                  line_read_line;
  isz_pkg::seg_mask_t                                     line_read_mask;
  isz_pkg::ctx_t                                          writeback_data;
  isz_pkg::seg_mask_t [          LINES-1:0]               dirty_set;
  waiter_t                                                append_tail;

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

  // Choose the victim among idle lines. A line whose release is still on its way to the line
  // RAM keeps its owner in the waiter queue, so it is never idle.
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

  // Offer grant reads for owners of ready lines. A direct port gets none while a fill or drain
  // waits behind its releases, so its releases stop within a hold time.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      line_t line;
      line = grant_line[p];
      grant_request[p] = grant_valid[p] && line_state[line] == LINE_READY && queue_busy[line]
          && queue_head[line] == {port_t'(p), grant_slot[p]} && !(DIRECT[p] && write_stalled);
      port_dirty[p] = VIEWS[p] & line_dirty[line];
      port_conflict[p] = writeback_needed && (port_dirty[p] & evict_head.mask) != '0;
    end
  end

  // Report the waiters at the head of a ready line, for ports that let grants pass
  always_comb begin
    grant_ready = '0;
    for (int i = 0; i < LINES; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int k = 0; k < MAX_HELD; k++) begin
          if (line_state[i] == LINE_READY && queue_busy[i]
              && queue_head[i] == {port_t'(p), slot_t'(k)}) begin
            grant_ready[p][k] = 1'b1;
          end
        end
      end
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
    grant_pick_view  = '0;
    grant_pick_dirty = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (grant_pick[p]) begin
        grant_pick_line  = grant_pick_line | grant_line[p];
        grant_pick_view  = grant_pick_view | VIEWS[p];
        grant_pick_dirty = grant_pick_dirty | port_dirty[p];
      end
    end
    pick_conflict = (grant_pick & port_conflict) != '0;
  end

  // Share the dirty copy's read port between grants and write-backs, taking turns when a
  // waiting grant needs a dirty segment that the write-back reads. The write-back looks at every
  // waiting grant rather than the arbiter's pick to keep the pick off its path.
  assign writeback_needed = evict_valid && evict_head.mask != '0;
  assign read_contention = (grant_request & port_conflict) != '0;
  assign writeback_go = writeback_needed && fill_ready && (writeback_first || !read_contention);
  assign grant_read_go = grant_pick != '0 && !(writeback_go && pick_conflict);
  assign evict_pop = evict_valid && fill_ready && (writeback_go || !writeback_needed);
  assign grant_take = grant_read_go ? grant_pick : '0;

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
      .s_valid(fill_push),
      .s_ready(fill_ready),
      .s_data (evict_head.line),
      .m_valid(fill_valid),
      .m_ready(fill_pop),
      .m_data (fill_line),
      .level  (fill_level)
  );

  // Take the fill straight from the eviction leaving the queue when no older fill waits. Its
  // write-back reads the line in this cycle and the fill writes it a cycle later, and the bank
  // is read now and written back next cycle, so neither order is broken.
  assign fill_candidate = fill_valid || evict_pop;
  assign fill_line_next = fill_valid ? fill_line : evict_head.line;
  assign fill_conn = line_tag[fill_line_next];
  assign fill_bank = bank_of(fill_conn);
  assign fill_row = row_of(fill_conn);
  assign fill_possible = fill_candidate
      && !(writeback_write_valid && writeback_write_bank == fill_bank);
  assign fill_pop = fill_go && fill_valid;
  assign fill_push = evict_pop && !(fill_go && !fill_valid);

  // Write the fill into the clean copy one cycle after the bank read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_write_valid <= 1'b0;
      fill_write_line  <= '0;
    end else begin
      fill_write_valid <= fill_go;
      fill_write_line  <= fill_line_next;
    end
  end

  assign fill_go = fill_possible;

  // Direct releases take their segments' write ports of the dirty copy in their own cycle. The
  // drain in the write stage writes the rest and keeps the blocked segments for the next cycle,
  // which works because the port buffer holds its read data until its next read.
  always_comb begin
    direct_write = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (DIRECT[p] && direct_valid[p]) direct_write = direct_write | direct_mask[p];
    end
  end

  assign op_write   = write_valid ? write_mask & ~direct_write : '0;
  assign write_done = write_valid && (write_mask & direct_write) == '0;
  assign write_free = !write_valid || write_done;

  // Start a drain when the write stage frees up, round robin over the ports. Fills write the
  // other copy, so a drain never waits for a fill.
  isz_rr_arb #(
      .N(PORTS)
  ) u_drain_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drain_valid),
      .gnt    (drain_pick),
      .advance(drain_go)
  );

  assign drain_go   = write_free && drain_valid != '0;
  assign drain_take = drain_go ? drain_pick : '0;

  // Hold the drain until every segment of it is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid   <= 1'b0;
      write_line    <= '0;
      write_mask    <= '0;
      write_pick    <= '0;
      write_port    <= '0;
      write_slot    <= '0;
      write_stalled <= 1'b0;
    end else begin
      write_stalled <= write_valid && !write_done;
      if (drain_go) begin
        write_valid <= 1'b1;
        write_pick  <= drain_pick;
        write_line  <= '0;
        write_mask  <= '0;
        write_port  <= '0;
        write_slot  <= '0;
        for (int p = 0; p < PORTS; p++) begin
          if (drain_pick[p]) begin
            write_line <= drain_line[p];
            write_mask <= drain_mask[p];
            write_port <= port_t'(p);
            write_slot <= drain_slot[p];
          end
        end
      end else if (write_done) begin
        write_valid <= 1'b0;
      end else begin
        write_mask <= write_mask & direct_write;
      end
    end
  end

  // Tell the other slice which port buffer's output this slice still needs
  assign drain_hold = write_valid ? write_pick : '0;
  assign drain_done = write_done ? write_pick : '0;

  // Address and source of each segment's release write. After reset, line 0 of the dirty copy
  // is written with zeros, because no source is selected then.
  always_comb begin
    for (int seg = 0; seg < SEGS; seg++) begin
      release_enable[seg] = direct_write[seg] || op_write[seg] || init_clear;
      release_line[seg]   = op_write[seg] ? write_line : '0;
      release_port[seg]   = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (OWNER[seg][p] && direct_valid[p] && direct_mask[p][seg]) begin
          release_line[seg]    = direct_line[p];
          release_port[seg][p] = 1'b1;
        end
        if (op_write[seg] && write_pick[p]) release_port[seg][p] = 1'b1;
      end
    end
  end

  // Read line 0 of the dirty copy for the whole init sweep, so the banks are cleared from the
  // line RAM's output and their write data needs no gate
  assign line_read_valid = writeback_go || init_read;
  assign line_read_line  = init_read ? '0 : evict_head.line;
  assign line_read_mask  = init_read ? '1 : evict_head.mask;

  isz_ctx_line_ram #(
      .LINES(LINES),
      .VIEWS(VIEWS)
  ) u_line_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_valid     (fill_write_valid),
      .fill_line      (fill_write_line),
      .fill_data      (fill_data),
      .release_enable (release_enable),
      .release_line   (release_line),
      .release_port   (release_port),
      .release_data   (release_data),
      .grant_valid    (grant_read_go),
      .grant_line     (grant_pick_line),
      .grant_view     (grant_pick_view),
      .grant_dirty    (grant_pick_dirty),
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

  // Collect the dirty segments written to each line
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      dirty_set[i] = write_line == line_t'(i) ? op_write : '0;
      for (int p = 0; p < PORTS; p++) begin
        if (DIRECT[p] && direct_valid[p] && direct_line[p] == line_t'(i)) begin
          dirty_set[i] = dirty_set[i] | direct_mask[p];
        end
      end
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
      for (int i = 0; i < LINES; i++) line_dirty[i] <= line_dirty[i] | dirty_set[i];
      if (evict_push) begin
        line_valid[victim_line] <= 1'b1;
        line_tag[victim_line]   <= pick_conn;
        line_state[victim_line] <= LINE_MISS;
        line_dirty[victim_line] <= '0;
      end
      if (fill_go) line_state[fill_line_next] <= LINE_FILLING;

      // Keep a line from grant reads in the cycle of its fill write, because a read in that
      // cycle would return the old data
      if (fill_write_valid) line_state[fill_write_line] <= LINE_READY;
    end
  end

  // Append admitted acquires and pop owners whose release is in the line RAM. The owner leaves
  // only in the cycle its last segment is written, so the next owner's grant read comes a
  // cycle later and sees it.
  always_comb begin
    waiter_t head;
    waiter_t next;
    head = queue_head[write_line];
    next = waiter_next[head.port][head.slot];
    for (int i = 0; i < LINES; i++) begin
      queue_append[i] = admit_go && admit_line == line_t'(i);
      queue_pop[i] = write_done && write_line == line_t'(i);
      pop_next[i] = queue_pop[i] ? next : '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (DIRECT[p]) begin
        head = queue_head[direct_line[p]];
        next = waiter_next[head.port][head.slot];
        for (int i = 0; i < LINES; i++) begin
          if (direct_valid[p] && direct_line[p] == line_t'(i)) begin
            queue_pop[i] = 1'b1;
            pop_next[i]  = pop_next[i] | next;
          end
        end
      end
    end
  end

  assign append_tail = queue_tail[admit_line];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_busy  <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      waiter_next <= '0;
    end else begin
      // Link the admitted acquire behind the tail of a line that keeps waiters
      if (admit_go && queue_busy[admit_line]
          && !(queue_pop[admit_line] && queue_head[admit_line] == append_tail)) begin
        waiter_next[append_tail.port][append_tail.slot] <= pick_waiter;
      end
      for (int i = 0; i < LINES; i++) begin
        if (queue_pop[i] && queue_head[i] == queue_tail[i]) begin
          queue_busy[i] <= queue_append[i];
          queue_head[i] <= pick_waiter;
          queue_tail[i] <= pick_waiter;
        end else begin
          if (queue_pop[i]) queue_head[i] <= pop_next[i];
          if (queue_append[i] && !queue_busy[i]) begin
            queue_busy[i] <= 1'b1;
            queue_head[i] <= pick_waiter;
            queue_tail[i] <= pick_waiter;
          end else if (queue_append[i]) begin
            queue_tail[i] <= pick_waiter;
          end
        end
      end
    end
  end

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

  // Track which lines have a granted owner that has not yet left the queue
  logic [LINES-1:0] line_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_held <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) if (queue_pop[i]) line_held[i] <= 1'b0;
      if (grant_read_go) line_held[grant_pick_line] <= 1'b1;
    end
  end

  // One holder per line, so per connection, and only the holder's release unlocks it
  a_one_holder_per_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_read_go |-> !line_held[grant_pick_line]);

  for (genvar i = 0; i < LINES; i++) begin : g_line_check
    a_release_by_holder :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_pop[i] |-> line_held[i]);

    a_held_line_not_victim :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        line_held[i] |-> !victim_vector[i]);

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

  for (genvar s = 0; s < SEGS; s++) begin : g_segment_check
    a_one_direct_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(OWNER[s]));
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    if (DIRECT[p]) begin : g_direct
      a_direct_by_owner :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          direct_valid[p] |-> queue_head[direct_line[p]].port == port_t'(p)
          && line_state[direct_line[p]] == LINE_READY);

      a_direct_port_never_drains :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !drain_valid[p]);
    end else begin : g_buffered
      a_buffered_port_never_direct :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !direct_valid[p]);
    end
  end

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      init_clear || init_read |-> !write_valid && !writeback_go && direct_write == '0
      && !fill_write_valid);

  a_hit_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(hit_vector));

  a_drain_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_valid |-> queue_head[write_line] == {write_port, write_slot});

  a_fill_into_pending_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_write_valid |-> line_state[fill_write_line] == LINE_FILLING);

  a_one_grant_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant_take));

  a_evict_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) evict_push |-> evict_ready);

  a_fill_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_push |-> fill_ready);

  a_misses_fit_in_cache :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(evict_level) + 32'(fill_level) <= LINES);

  a_fill_of_missing_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_candidate |-> line_state[fill_line_next] == LINE_MISS);

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain_go |-> write_free);

  // A line is never a victim while its release is on its way
  a_no_victim_with_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      evict_push && write_valid |-> victim_line != write_line);
`endif

endmodule
