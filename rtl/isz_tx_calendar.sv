// Calendar pacer

module isz_tx_calendar #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    localparam int CONNS = CFG.conns,
    localparam int ADDR_W = $clog2(CONNS),
    localparam int SLOTS = CFG.cal_slots,
    localparam int SLOT_NS = CFG.cal_slot_ns,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int SHIFT = $clog2(SLOT_NS),
    localparam int SWEEP = CONNS > SLOTS ? CONNS : SLOTS,
    localparam int SWEEP_W = $clog2(SWEEP)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           init_done,
    output logic           cal_init_done,
    // The calendar works on the low 32 bits of the time
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::time_t now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           insert_valid,
    output logic           insert_ready,
    input  isz_pkg::conn_t insert_conn,
    input  isz_pkg::t1_t   insert_due,
    input  isz_pkg::gen_t  insert_gen,
    input  logic           lift_valid,
    input  isz_pkg::conn_t lift_conn,
    input  isz_pkg::gen_t  lift_gen,
    output logic           ready_valid,
    output isz_pkg::conn_t ready_conn,
    output logic           far_tick
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam t1_t SLOT_STEP = t1_t'(SLOT_NS);
  localparam t1_t HORIZON = t1_t'((SLOTS - 1) * SLOT_NS);
  localparam t1_t SPLICE_LEAD = t1_t'(SPLICE_LEAD_NS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] position_t;
  typedef logic [ADDR_W:0] node_addr_t;

  // Every connection owns two nodes, so a copy passed over by a lift can stay in its slot while
  // the other copy is placed again
  typedef struct packed {
    logic  copy;
    conn_t conn;
  } node_t;

  typedef struct packed {
    logic  valid;
    node_t head;
    node_t tail;
  } slot_entry_t;

  // Copies of a connection in the calendar. A used copy that is not live is stale and is dropped
  // when it is drained. Pending means that both copies are stale, one of them already in the due
  // list, and the connection leaves with whichever is drained first. The position of a used copy
  // is its slot with one lap bit above it. The generation is that of the last set-up or insert.
  typedef struct packed {
    gen_t            gen;
    logic            pending;
    logic      [1:0] used;
    logic      [1:0] live;
    position_t [1:0] position;
  } place_t;

  function automatic node_addr_t node_addr(node_t node);
    return {node.copy, node.conn[ADDR_W-1:0]};
  endfunction

  // Clear the slots and places after reset
  logic [SWEEP_W:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr    <= '0;
      cal_init_done <= 1'b0;
    end else if (!cal_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == (SWEEP_W + 1)'(SWEEP - 1)) cal_init_done <= 1'b1;
    end
  end

  // Start the cursor at the first slot boundary after the sweep
  typedef enum logic [1:0] {
    CURSOR_IDLE  = 2'd0,
    CURSOR_ALIGN = 2'd1,
    CURSOR_RUN   = 2'd2
  } cursor_state_e;

  cursor_state_e cursor_state;
  slot_t         cursor_slot;
  position_t     cursor_position;
  t1_t           cursor_start;
  t1_t           splice_time;
  logic          splice_due;
  logic          s0_splice;
  t1_t           now_low;

  assign now_low         = now[T1_W-1:0];
  assign splice_due      = cursor_state == CURSOR_RUN && t1_before_eq(splice_time, now_low);
  assign cursor_position = cursor_start[SHIFT+:SLOT_W+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_state <= CURSOR_IDLE;
      cursor_slot  <= '0;
      cursor_start <= '0;
      splice_time  <= '0;
    end else begin
      case (cursor_state)
        CURSOR_IDLE: begin
          if (init_done && cal_init_done) begin
            cursor_start <= (now_low + SLOT_STEP - 1'b1) & ~(SLOT_STEP - 1'b1);
            cursor_state <= CURSOR_ALIGN;
          end
        end
        CURSOR_ALIGN: begin
          cursor_slot  <= cursor_start[SHIFT+:SLOT_W];
          splice_time  <= cursor_start - SPLICE_LEAD;
          cursor_state <= CURSOR_RUN;
        end
        default: begin
          if (s0_splice) begin
            cursor_slot  <= cursor_slot + 1'b1;
            cursor_start <= cursor_start + SLOT_STEP;
            splice_time  <= splice_time + SLOT_STEP;
          end
        end
      endcase
    end
  end

  // Tick every half horizon for the far list
  assign far_tick = s0_splice && cursor_slot[SLOT_W-2:0] == '0;

  // Hold a set-up for one cycle, then lift ahead of every other place operation
  logic  lift_held;
  conn_t lift_held_conn;
  gen_t  lift_held_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_held      <= 1'b0;
      lift_held_conn <= '0;
      lift_held_gen  <= '0;
    end else begin
      lift_held      <= lift_valid;
      lift_held_conn <= lift_conn;
      lift_held_gen  <= lift_gen;
    end
  end

  // Due list of spliced slots, in the calendar's link RAM
  logic  due_valid;
  node_t due_head;
  logic  due_append;
  node_t due_link_rdata;
  logic  due_link_we;
  node_t due_link_waddr;
  node_t due_link_wdata;

  // Track the take-back of a stale copy and the insert that waits for it
  typedef enum logic [1:0] {
    TAKE_IDLE   = 2'd0,
    TAKE_SETTLE = 2'd1,
    TAKE_READ   = 2'd2,
    TAKE_UNLINK = 2'd3
  } take_state_e;

  take_state_e take_state;
  logic        take_busy;
  node_t       take_node;
  slot_t       take_slot;
  logic        retry_valid;
  conn_t       retry_conn;
  t1_t         retry_due;
  gen_t        retry_gen;

  assign take_busy = take_state != TAKE_IDLE;

  // Pick one slot operation and one place operation a cycle. An insert goes ahead of the drain,
  // because a held insert stops every finish of the data class behind it. A take-back holds
  // every operation but a lift until its unlink is written, and its insert then goes first.
  logic  s0_insert;
  logic  s0_retry;
  logic  s0_place_insert;
  logic  s0_lift;
  logic  s0_drain;
  slot_t s0_slot;
  conn_t s0_conn;
  gen_t  s0_gen;
  t1_t   s0_due;

  assign s0_splice       = splice_due && !take_busy;
  assign s0_lift         = lift_held;
  assign s0_retry        = retry_valid && !splice_due && !lift_held;
  assign insert_ready    = cursor_state == CURSOR_RUN && !splice_due && !lift_held && !take_busy &&
                           !retry_valid;
  assign s0_insert       = insert_valid && insert_ready;
  assign s0_place_insert = s0_insert || s0_retry;
  assign s0_drain        = due_valid && !lift_held && !s0_place_insert && !take_busy;

  always_comb begin
    s0_conn = retry_valid ? retry_conn : insert_conn;
    if (s0_lift) s0_conn = lift_held_conn;
    else if (s0_drain) s0_conn = due_head.conn;
  end

  always_comb begin
    s0_gen = retry_valid ? retry_gen : insert_gen;
    if (s0_lift) s0_gen = lift_held_gen;
  end

  assign s0_due = retry_valid ? retry_due : insert_due;

  // Pick the slot of an insert, clamped to the horizon
  t1_t       ahead;
  // The slot is taken from the middle bits of rounded
  // verilator lint_off UNUSEDSIGNAL
  t1_t       rounded;
  // verilator lint_on UNUSEDSIGNAL
  slot_t     insert_slot;
  position_t insert_position;

  assign ahead   = s0_due - cursor_start;
  assign rounded = s0_due + SLOT_STEP - 1'b1;

  always_comb begin
    if (ahead[T1_W-1] || ahead == '0) insert_slot = cursor_slot;
    else if (ahead > HORIZON) insert_slot = cursor_slot - 1'b1;
    else insert_slot = rounded[SHIFT+:SLOT_W];
  end

  assign insert_position = cursor_position + position_t'(slot_t'(insert_slot - cursor_slot));
  assign s0_slot         = s0_splice ? cursor_slot : insert_slot;

  // Hold the operations for the RAM reads
  logic      s1_splice;
  logic      s1_insert;
  logic      s1_lift;
  logic      s1_drain;
  slot_t     s1_slot;
  position_t s1_position;
  conn_t     s1_conn;
  gen_t      s1_gen;
  t1_t       s1_due;
  logic      s1_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_splice   <= 1'b0;
      s1_insert   <= 1'b0;
      s1_lift     <= 1'b0;
      s1_drain    <= 1'b0;
      s1_slot     <= '0;
      s1_position <= '0;
      s1_conn     <= '0;
      s1_gen      <= '0;
      s1_due      <= '0;
      s1_copy     <= 1'b0;
    end else begin
      s1_splice   <= s0_splice;
      s1_insert   <= s0_place_insert;
      s1_lift     <= s0_lift;
      s1_drain    <= s0_drain;
      s1_slot     <= s0_slot;
      s1_position <= insert_position;
      s1_conn     <= s0_conn;
      s1_gen      <= s0_gen;
      s1_due      <= s0_due;
      s1_copy     <= due_head.copy;
    end
  end

  // Slot RAM
  slot_entry_t ram_rdata;
  slot_entry_t ram_wdata;
  slot_t       ram_waddr;
  logic        ram_we;
  slot_entry_t s1_entry;
  slot_entry_t s1_entry_next;
  logic        s1_write;
  logic        take_read;
  logic        unlink_slot_write;
  slot_entry_t unlink_entry;

  isz_ram_1r1w #(
      .DEPTH         (SLOTS),
      .WIDTH         ($bits(slot_entry_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_slots (
      .clk  (clk),
      .re   (s0_splice || s0_place_insert || take_read),
      .raddr(take_read ? take_slot : s0_slot),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  always_comb begin
    ram_we    = 1'b1;
    ram_waddr = sweep_addr[SLOT_W-1:0];
    ram_wdata = '0;
    if (cal_init_done) begin
      ram_we    = s1_write || unlink_slot_write;
      ram_waddr = unlink_slot_write ? take_slot : s1_slot;
      ram_wdata = unlink_slot_write ? unlink_entry : s1_entry_next;
    end
  end

  // Forward the slot write of the previous operation
  logic        forward_valid;
  slot_t       forward_slot;
  slot_entry_t forward_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
      forward_slot  <= '0;
      forward_entry <= '0;
    end else begin
      forward_valid <= s1_write;
      forward_slot  <= s1_slot;
      forward_entry <= s1_entry_next;
    end
  end

  assign s1_entry = forward_valid && forward_slot == s1_slot ? forward_entry : ram_rdata;

  // Place RAM
  place_t place_rdata;
  place_t s1_place;
  place_t s1_place_next;
  logic   s1_place_write;

  isz_ram_1r1w #(
      .DEPTH         (CONNS),
      .WIDTH         ($bits(place_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_places (
      .clk  (clk),
      .re   (s0_lift || s0_drain || s0_place_insert),
      .raddr(s0_conn[ADDR_W-1:0]),
      .rdata(place_rdata),
      .we   (!cal_init_done || s1_place_write),
      .waddr(cal_init_done ? s1_conn[ADDR_W-1:0] : sweep_addr[ADDR_W-1:0]),
      .wdata(cal_init_done ? s1_place_next : '0)
  );

  // Forward the place write of the previous operation
  logic   place_forward_valid;
  conn_t  place_forward_conn;
  place_t place_forward;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_forward_valid <= 1'b0;
      place_forward_conn  <= '0;
      place_forward       <= '0;
    end else begin
      place_forward_valid <= s1_place_write;
      place_forward_conn  <= s1_conn;
      place_forward       <= s1_place_next;
    end
  end

  assign s1_place = place_forward_valid && place_forward_conn == s1_conn ? place_forward :
                    place_rdata;

  // Take a free copy for an insert of the current generation
  logic  s1_current;
  logic  s1_copy_free;
  logic  s1_place_copy;
  node_t s1_node;

  assign s1_current    = s1_place.gen == s1_gen;
  assign s1_copy_free  = s1_place.used != 2'b11;
  assign s1_place_copy = s1_insert && s1_current && s1_copy_free;
  assign s1_node       = '{copy: s1_place.used[0], conn: s1_conn};

  // Find which stale copies still wait in a slot chain. A copy in the slot that is spliced in
  // this cycle is counted as in the due list already.
  position_t [1:0] s1_distance;
  logic      [1:0] s1_chained;
  logic            s1_later;
  logic            s1_take;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      s1_distance[copy] = s1_place.position[copy] - cursor_position;
      s1_chained[copy]  = !s1_distance[copy][SLOT_W] && !(s0_splice && s1_distance[copy] == '0);
    end
  end

  assign s1_later = s1_distance[1] > s1_distance[0];
  assign s1_take  = s1_insert && s1_current && !s1_copy_free && s1_chained == 2'b11 && !take_busy;

  // Update the places, and hand the connection of a live copy or a lift to the ready list
  logic s1_hand;

  always_comb begin
    s1_place_next  = s1_place;
    s1_place_write = 1'b0;
    s1_hand        = 1'b0;
    if (s1_lift) begin
      s1_hand               = s1_place.live != '0 || s1_place.pending;
      s1_place_write        = 1'b1;
      s1_place_next.gen     = s1_gen;
      s1_place_next.live    = '0;
      s1_place_next.pending = 1'b0;
    end else if (s1_drain) begin
      s1_hand                     = s1_place.live[s1_copy] || s1_place.pending;
      s1_place_write              = 1'b1;
      s1_place_next.used[s1_copy] = 1'b0;
      s1_place_next.live[s1_copy] = 1'b0;
      s1_place_next.pending       = 1'b0;
    end else if (s1_insert && !s1_current) begin
      // Hand back an insert decided before the last set-up, which the lift could not reach. Take
      // its generation, so that an unknown generation costs one hand at most.
      s1_hand           = 1'b1;
      s1_place_write    = 1'b1;
      s1_place_next.gen = s1_gen;
    end else if (s1_insert && s1_copy_free) begin
      s1_place_write                       = 1'b1;
      s1_place_next.used[s1_node.copy]     = 1'b1;
      s1_place_next.live[s1_node.copy]     = 1'b1;
      s1_place_next.position[s1_node.copy] = s1_position;
    end else if (s1_insert && s1_chained != 2'b11) begin
      // A stale copy in the due list is drained before the slot of this insert is spliced
      s1_place_write        = 1'b1;
      s1_place_next.pending = 1'b1;
    end else if (s1_take) begin
      // Free the later stale copy now, because the insert waits until it is unlinked
      s1_place_write               = 1'b1;
      s1_place_next.used[s1_later] = 1'b0;
    end else if (s1_insert) begin
      // Hand back an insert that meets a take-back already under way
      s1_hand = 1'b1;
    end
  end

  assign ready_valid = s1_hand;
  assign ready_conn  = s1_conn;

  // Move a due slot to the due list, or push a node at the slot head because order within a
  // slot is free
  logic link_write;

  always_comb begin
    s1_write      = 1'b0;
    s1_entry_next = s1_entry;
    due_append    = 1'b0;
    link_write    = 1'b0;
    if (s1_splice) begin
      due_append          = s1_entry.valid;
      s1_write            = s1_entry.valid;
      s1_entry_next.valid = 1'b0;
    end else if (s1_place_copy) begin
      link_write = s1_entry.valid;
      s1_write = 1'b1;
      s1_entry_next = '{
          valid: 1'b1,
          head: s1_node,
          tail: s1_entry.valid ? s1_entry.tail : s1_node
      };
    end
  end

  // Keep the previous node of every node in a slot chain. That of a head is left stale, because
  // the slot entry names the head.
  logic  prev_write;
  node_t prev_waddr;
  node_t prev_wdata;
  node_t prev_rdata;
  logic  unlink_link_write;
  logic  unlink_prev_write;
  node_t take_next;

  always_comb begin
    prev_write = s1_place_copy && s1_entry.valid;
    prev_waddr = s1_entry.head;
    prev_wdata = s1_node;
    if (unlink_prev_write) begin
      prev_write = 1'b1;
      prev_waddr = take_next;
      prev_wdata = prev_rdata;
    end
  end

  isz_ram_1r1w #(
      .DEPTH         (2 * CONNS),
      .WIDTH         ($bits(node_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_prevs (
      .clk  (clk),
      .re   (take_read),
      .raddr(node_addr(take_node)),
      .rdata(prev_rdata),
      .we   (prev_write),
      .waddr(node_addr(prev_waddr)),
      .wdata(prev_wdata)
  );

  // Take back a stale copy from its slot chain. Wait one cycle first, so that the operation
  // picked beside its insert has written the RAMs before they are read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_state  <= TAKE_IDLE;
      take_node   <= '0;
      take_slot   <= '0;
      retry_valid <= 1'b0;
      retry_conn  <= '0;
      retry_due   <= '0;
      retry_gen   <= '0;
    end else begin
      case (take_state)
        TAKE_IDLE: begin
          if (s1_take) begin
            take_state  <= TAKE_SETTLE;
            take_node   <= '{copy: s1_later, conn: s1_conn};
            take_slot   <= s1_place.position[s1_later][SLOT_W-1:0];
            retry_conn  <= s1_conn;
            retry_due   <= s1_due;
            retry_gen   <= s1_gen;
          end
        end
        TAKE_SETTLE: take_state <= TAKE_READ;
        TAKE_READ:   take_state <= TAKE_UNLINK;
        default: begin
          take_state  <= TAKE_IDLE;
          retry_valid <= 1'b1;
        end
      endcase
      if (s0_retry) retry_valid <= 1'b0;
    end
  end

  assign take_read = take_state == TAKE_READ;

  // Unlink the copy from its slot chain
  logic take_head;
  logic take_tail;

  assign take_next = due_link_rdata;
  assign take_head = ram_rdata.head == take_node;
  assign take_tail = ram_rdata.tail == take_node;

  always_comb begin
    unlink_slot_write = 1'b0;
    unlink_link_write = 1'b0;
    unlink_prev_write = 1'b0;
    unlink_entry      = ram_rdata;
    if (take_state == TAKE_UNLINK) begin
      if (take_head && take_tail) begin
        unlink_slot_write  = 1'b1;
        unlink_entry.valid = 1'b0;
      end else if (take_head) begin
        unlink_slot_write = 1'b1;
        unlink_entry.head = take_next;
      end else if (take_tail) begin
        unlink_slot_write = 1'b1;
        unlink_entry.tail = prev_rdata;
      end else begin
        unlink_link_write = 1'b1;
        unlink_prev_write = 1'b1;
      end
    end
  end

  isz_tx_list #(
      .T(node_t)
  ) u_due (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (due_valid),
      .head       (due_head),
      .pop        (s0_drain),
      .link_rdata (due_link_rdata),
      .append     (due_append),
      .append_head(s1_entry.head),
      .append_tail(s1_entry.tail),
      .link_we    (due_link_we),
      .link_waddr (due_link_waddr),
      .link_wdata (due_link_wdata)
  );

  // Link RAM of the slot chains and the due list
  node_addr_t link_waddr;
  node_t      link_wdata;

  always_comb begin
    link_waddr = node_addr(s1_node);
    link_wdata = s1_entry.head;
    if (due_link_we) begin
      link_waddr = node_addr(due_link_waddr);
      link_wdata = due_link_wdata;
    end else if (unlink_link_write) begin
      link_waddr = node_addr(prev_rdata);
      link_wdata = take_next;
    end
  end

  isz_ram_1r1w #(
      .DEPTH         (2 * CONNS),
      .WIDTH         ($bits(node_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_links (
      .clk  (clk),
      .re   (s0_drain || take_read),
      .raddr(take_read ? node_addr(take_node) : node_addr(due_head)),
      .rdata(due_link_rdata),
      .we   (due_link_we || link_write || unlink_link_write),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  initial begin
    assert (SLOT_NS == (1 << SHIFT));
    assert (SLOTS == (1 << SLOT_W));
  end

  logic s1_place_op;

  assign s1_place_op = s1_lift || s1_drain || s1_insert;

  a_one_place_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {s1_lift, s1_drain, s1_insert}
  ));

  a_one_slot_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(s1_splice && s1_insert));

  a_one_link_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(due_link_we && link_write));

  a_live_copies_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_place_op |-> (s1_place.live & ~s1_place.used) == '0 && s1_place.live != 2'b11);

  a_pending_when_both_stale :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_place_op && s1_place.pending |-> s1_place.used == 2'b11 && s1_place.live == '0);

  a_drain_of_used_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_drain |-> s1_place.used[s1_copy]);

  a_insert_of_waiting_connection :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_insert |-> s1_place.live == '0 && !s1_place.pending);

  a_take_back_in_chain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_state == TAKE_UNLINK |-> ram_rdata.valid && (take_head || prev_rdata != take_node) &&
      (take_tail || take_next != take_node));

  a_take_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_read || take_state == TAKE_UNLINK |-> !s1_splice && !s1_insert && !s1_drain);

  a_pending_behind_due_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_place_write && s1_place_next.pending && !s1_place.pending |-> s1_chained != 2'b11);

  a_one_unlink_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      unlink_link_write |-> !due_link_we && !link_write);

  a_lift_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lift_valid |-> cal_init_done);

  a_splice_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s0_splice |=> cursor_slot == $past(
      cursor_slot
  ) + 1'b1);

  a_insert_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      insert_valid && !insert_ready |=> insert_valid && $stable(
      insert_conn
  ));
`endif

endmodule
