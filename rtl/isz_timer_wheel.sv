// Two-level timer wheel

module isz_timer_wheel #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
    input  isz_pkg::time_t     now,
    input  logic               arm_valid,
    output logic               arm_ready,
    input  isz_pkg::timer_id_t arm_id,
    input  logic               arm_cancel,
    input  isz_pkg::time_t     arm_deadline,
    output logic               fire_valid,
    input  logic               fire_ready,
    output isz_pkg::timer_id_t fire_id
);

  localparam int TIMERS = isz_pkg::timer_count(CFG);
  localparam int INDEX_W = $clog2(TIMERS);
  localparam int L0_SLOTS = CFG.wheel_l0_slots;
  localparam int L1_SLOTS = CFG.wheel_l1_slots;
  localparam int L0_W = $clog2(L0_SLOTS);
  localparam int L1_W = $clog2(L1_SLOTS);
  localparam int SLOT_SHIFT = $clog2(CFG.wheel_slot_ns);
  localparam int BLOCK_SHIFT = L0_W - 1;
  localparam int LABEL_W = (L0_W > L1_W ? L0_W : L1_W) + 1;
  localparam int INIT_COUNT = TIMERS > L0_SLOTS ? TIMERS : L0_SLOTS;
  localparam int INIT_W = $clog2(INIT_COUNT);
  localparam int FIRE_DEPTH = 4;
  localparam int PLACE_DEPTH = 4;

  // Deadlines are kept as 40-bit ns with the five bits below a slot dropped,
  // because a slot is walked only after it has fully passed. Every comparison
  // is serial, so a deadline must lie within 2^39 ns (about 9 minutes) of now.
  localparam int DEADLINE_W = 40;
  localparam int TICK_W = DEADLINE_W - SLOT_SHIFT;
  localparam int BLOCK_W = TICK_W - BLOCK_SHIFT;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [LABEL_W-1:0] label_t;
  typedef logic [L0_W-1:0] slot0_t;
  typedef logic [L1_W-1:0] slot1_t;

  typedef struct packed {
    logic   valid;
    index_t index;
  } link_t;

  // A level-0 label is the slot tick modulo twice the level size and a level-1
  // label is the block number modulo twice the level size, so a slot that is
  // being walked is told apart from the same slot one turn later.
  typedef struct packed {
    logic   armed;
    logic   linked;
    logic   level;
    label_t label;
    tick_t  deadline;
  } entry_t;

  typedef struct packed {
    logic   past;
    logic   level;
    label_t label;
  } place_t;

  typedef struct packed {
    isz_pkg::timer_id_t id;
    logic               cancel;
    isz_pkg::time_t     deadline;
  } arm_t;

  typedef enum logic [2:0] {
    OP_NONE         = 3'd0,
    OP_ARM          = 3'd1,
    OP_PLACE        = 3'd2,
    OP_DETACH       = 3'd3,
    OP_WALK         = 3'd4,
    OP_CASCADE_HEAD = 3'd5,
    OP_CASCADE      = 3'd6
  } op_e;

  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_REWRITE = 3'd1,
    ACT_INSERT  = 3'd2,
    ACT_UNLINK  = 3'd3,
    ACT_FIRE    = 3'd4,
    ACT_DROP    = 3'd5,
    ACT_DEFER   = 3'd6
  } action_e;

  typedef struct packed {
    logic           valid;
    op_e            op;
    index_t         index;
    logic           cancel;
    tick_t          deadline;
    place_t         place;
    slot0_t         detach_slot;
    isz_pkg::time_t full_deadline;
  } stage1_t;

  typedef struct packed {
    logic           valid;
    op_e            op;
    action_e        action;
    index_t         index;
    logic           cancel;
    tick_t          deadline;
    place_t         place;
    entry_t         entry;
    link_t          next;
    index_t         prev;
    slot0_t         head0_slot;
    slot1_t         head1_slot;
    isz_pkg::time_t full_deadline;
  } stage2_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    entry_t data;
  } entry_write_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    link_t  data;
  } link_write_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    index_t data;
  } prev_write_t;

  typedef struct packed {
    logic   enable;
    slot0_t address;
    link_t  data;
  } head0_write_t;

  typedef struct packed {
    logic   enable;
    slot1_t address;
    link_t  data;
  } head1_write_t;

  // Slot for a deadline, seen from the cursor
  function automatic place_t place_of(tick_t deadline, tick_t cursor);
    tick_t  difference;
    block_t block;
    block_t cursor_block;
    block_t block_difference;
    place_t place;
    difference = deadline - cursor;
    block = deadline[TICK_W-1:BLOCK_SHIFT];
    cursor_block = cursor[TICK_W-1:BLOCK_SHIFT];
    block_difference = block - cursor_block;
    place = '0;
    place.past = difference[TICK_W-1];
    if (place.past) begin
      place.label = LABEL_W'(cursor[L0_W:0]);
    end else if (block_difference <= block_t'(1)) begin
      place.label = LABEL_W'(deadline[L0_W:0]);
    end else if (block_difference <= block_t'(L1_SLOTS)) begin
      place.level = 1'b1;
      place.label = LABEL_W'(block[L1_W:0]);
    end else begin
      // Park a deadline beyond the level-1 span in the last slot
      place.level = 1'b1;
      place.label = LABEL_W'({~cursor_block[L1_W], cursor_block[L1_W-1:0]});
    end
    return place;
  endfunction

  // Whether a new slot comes up before the one a linked timer sits in. The slot
  // being walked has offset -1, so a timer in it is only rewritten and the walk
  // places it.
  function automatic logic earlier(logic new_level, label_t new_label, logic old_level,
                                   label_t old_label, logic [L0_W:0] cursor_tick,
                                   logic [L1_W:0] cursor_block);
    logic [L0_W:0] new_offset;
    logic [L0_W:0] old_offset;
    logic [L1_W:0] new_block_offset;
    logic [L1_W:0] old_block_offset;
    new_offset = new_label[L0_W:0] - cursor_tick;
    old_offset = old_label[L0_W:0] - cursor_tick;
    new_block_offset = new_label[L1_W:0] - cursor_block;
    old_block_offset = old_label[L1_W:0] - cursor_block;
    if (!new_level) return old_level || $signed(new_offset) < $signed(old_offset);
    return old_level && new_block_offset < old_block_offset;
  endfunction

  logic                                     initializing;
  logic         [               INIT_W-1:0] init_index;

  tick_t                                    cursor;
  tick_t                                    cursor_lag;
  logic                                     cursor_due;
  logic                                     block_end;
  logic                                     cascade_done;
  logic                                     cascade_need_head;
  slot1_t                                   cascade_slot;
  logic                                     cascade_turn;
  link_t                                    walk_pointer;
  link_t                                    cascade_pointer;

  stage1_t                                  s1;
  stage2_t                                  s2;
  stage1_t                                  issue;

  logic                                     arm_in_valid;
  logic                                     arm_in_ready;
  arm_t                                     arm_in;
  logic                                     arm_head_valid;
  logic                                     arm_head_ready;
  arm_t                                     arm_head;

  logic                                     place_push;
  logic                                     place_push_ready;
  logic                                     place_head_valid;
  logic                                     place_head_ready;
  index_t                                   place_head;
  logic         [$clog2(PLACE_DEPTH+1)-1:0] place_level;

  logic                                     fire_push;
  logic                                     fire_push_ready;
  logic         [ $clog2(FIRE_DEPTH+1)-1:0] fire_level;

  entry_t                                   state_rdata;
  link_t                                    next_rdata;
  index_t                                   prev_rdata;
  link_t                                    head0_rdata;
  link_t                                    head1_rdata;

  logic                                     read_enable;
  entry_write_t                             state_write;
  link_write_t                              next_write;
  prev_write_t                              prev_write;
  head0_write_t                             head0_write;
  head1_write_t                             head1_write;
  entry_write_t                             state_last;
  link_write_t                              next_last;
  prev_write_t                              prev_last;
  head0_write_t                             head0_last;
  head1_write_t                             head1_last;

  logic                                     head0_read;
  slot0_t                                   head0_slot;
  logic                                     head1_read;
  slot1_t                                   head1_slot;

  entry_t                                   entry1;
  link_t                                    next1;
  index_t                                   prev1;
  place_t                                   entry_place1;
  action_e                                  action1;
  place_t                                   place1;
  tick_t                                    deadline1;

  entry_t                                   entry2;
  link_t                                    next2;
  index_t                                   prev2;
  link_t                                    head0_data2;
  link_t                                    head1_data2;
  link_t                                    insert_head2;
  link_t                                    unlink_head2;
  logic                                     cascade_applies2;
  logic                                     cascade_pop2;
  logic                                     cascade_resolved;
  link_t                                    cascade_result;

  link_t                                    walk_next;
  link_t                                    cascade_next;
  logic                                     s1_cascade;
  logic                                     s2_cascade;
  logic                                     s1_has_index;
  logic                                     walk_request;
  logic                                     detach_request;
  logic                                     place_request;
  logic                                     arm_request;
  logic                                     cascade_head_request;
  logic                                     cascade_request;
  logic                                     cascade_urgent;
  logic                                     place_credit;
  logic                                     fire_credit;
  logic                                     grant_walk;
  logic                                     grant_detach;
  logic                                     grant_place;
  logic                                     grant_arm;
  logic                                     grant_cascade;

  // Arm input
  assign arm_in_valid = arm_valid && !initializing;
  assign arm_ready    = arm_in_ready && !initializing;
  assign arm_in       = '{id: arm_id, cancel: arm_cancel, deadline: arm_deadline};

  isz_skid #(
      .T(arm_t)
  ) u_arm_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(arm_in_valid),
      .s_ready(arm_in_ready),
      .s_data (arm_in),
      .m_valid(arm_head_valid),
      .m_ready(arm_head_ready),
      .m_data (arm_head)
  );

  assign init_done = !initializing;

  // Clear one timer and one slot head per cycle, INIT_COUNT cycles in all
  // (8,192 at 2,048 connections)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initializing <= 1'b1;
      init_index   <= '0;
    end else if (initializing) begin
      init_index <= init_index + 1'b1;
      if (32'(init_index) == INIT_COUNT - 1) initializing <= 1'b0;
    end
  end

  // Timer RAMs
  isz_ram_1r1w #(
      .DEPTH(TIMERS),
      .WIDTH($bits(entry_t))
  ) u_state_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(issue.index),
      .rdata(state_rdata),
      .we   (state_write.enable),
      .waddr(state_write.address),
      .wdata(state_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH(TIMERS),
      .WIDTH($bits(link_t))
  ) u_next_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(issue.index),
      .rdata(next_rdata),
      .we   (next_write.enable),
      .waddr(next_write.address),
      .wdata(next_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH(TIMERS),
      .WIDTH(INDEX_W)
  ) u_prev_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(issue.index),
      .rdata(prev_rdata),
      .we   (prev_write.enable),
      .waddr(prev_write.address),
      .wdata(prev_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH(L0_SLOTS),
      .WIDTH($bits(link_t))
  ) u_head0_ram (
      .clk  (clk),
      .re   (head0_read),
      .raddr(head0_slot),
      .rdata(head0_rdata),
      .we   (head0_write.enable),
      .waddr(head0_write.address),
      .wdata(head0_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH(L1_SLOTS),
      .WIDTH($bits(link_t))
  ) u_head1_ram (
      .clk  (clk),
      .re   (head1_read),
      .raddr(head1_slot),
      .rdata(head1_rdata),
      .we   (head1_write.enable),
      .waddr(head1_write.address),
      .wdata(head1_write.data)
  );

  // Keep last cycle's writes for forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last <= '0;
      next_last  <= '0;
      prev_last  <= '0;
      head0_last <= '0;
      head1_last <= '0;
    end else begin
      state_last <= state_write;
      next_last  <= next_write;
      prev_last  <= prev_write;
      head0_last <= head0_write;
      head1_last <= head1_write;
    end
  end

  // Stage 1: forward the timer read and decide
  always_comb begin
    entry1 = state_rdata;
    next1  = next_rdata;
    prev1  = prev_rdata;
    if (state_last.enable && state_last.address == s1.index) entry1 = state_last.data;
    if (next_last.enable && next_last.address == s1.index) next1 = next_last.data;
    if (prev_last.enable && prev_last.address == s1.index) prev1 = prev_last.data;
  end

  assign entry_place1 = place_of(entry1.deadline, cursor);

  always_comb begin
    action1    = ACT_NONE;
    place1     = entry_place1;
    deadline1  = entry1.deadline;
    head0_read = 1'b0;
    head0_slot = entry_place1.label[L0_W-1:0];
    head1_read = 1'b0;
    head1_slot = entry_place1.label[L1_W-1:0];
    if (s1.valid) begin
      unique case (s1.op)
        OP_ARM: begin
          place1 = s1.place;
          if (!s1.cancel) deadline1 = s1.deadline;
          if (s1.cancel || (entry1.linked && !earlier(
                  s1.place.level,
                  s1.place.label,
                  entry1.level,
                  entry1.label,
                  cursor[L0_W:0],
                  cursor[BLOCK_SHIFT+:L1_W+1]
              ))) begin
            action1 = ACT_REWRITE;
          end else if (!entry1.linked) begin
            action1 = ACT_INSERT;
          end else begin
            action1 = ACT_UNLINK;
          end
          if (action1 == ACT_INSERT) begin
            head0_read = !s1.place.level;
            head0_slot = s1.place.label[L0_W-1:0];
            head1_read = s1.place.level;
            head1_slot = s1.place.label[L1_W-1:0];
          end else if (action1 == ACT_UNLINK) begin
            head0_read = !entry1.level;
            head0_slot = entry1.label[L0_W-1:0];
            head1_read = entry1.level;
            head1_slot = entry1.label[L1_W-1:0];
          end
        end
        OP_PLACE: begin
          if (entry1.armed && !entry1.linked) begin
            action1    = ACT_INSERT;
            head0_read = !entry_place1.level;
            head1_read = entry_place1.level;
          end
        end
        OP_DETACH: begin
          head0_read = 1'b1;
          head0_slot = s1.detach_slot;
        end
        OP_WALK: begin
          if (!entry1.armed) begin
            action1 = ACT_DROP;
          end else if (entry_place1.past) begin
            action1 = ACT_FIRE;
          end else begin
            action1    = ACT_INSERT;
            head0_read = !entry_place1.level;
            head1_read = entry_place1.level;
          end
        end
        OP_CASCADE_HEAD: begin
          head1_read = 1'b1;
          head1_slot = cascade_slot;
        end
        OP_CASCADE: begin
          head1_read = 1'b1;
          head1_slot = cascade_slot;
          if (!entry1.armed) begin
            action1 = ACT_DROP;
          end else if (!entry_place1.level) begin
            action1    = ACT_INSERT;
            head0_read = 1'b1;
          end else begin
            action1 = ACT_DEFER;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2.valid         <= s1.valid;
      s2.op            <= s1.op;
      s2.action        <= action1;
      s2.index         <= s1.index;
      s2.cancel        <= s1.cancel;
      s2.deadline      <= deadline1;
      s2.place         <= place1;
      s2.entry         <= entry1;
      s2.next          <= next1;
      s2.prev          <= prev1;
      s2.head0_slot    <= head0_slot;
      s2.head1_slot    <= head1_slot;
      s2.full_deadline <= s1.full_deadline;
    end
  end

  // Stage 2: forward again and write
  always_comb begin
    entry2      = s2.entry;
    next2       = s2.next;
    prev2       = s2.prev;
    head0_data2 = head0_rdata;
    head1_data2 = head1_rdata;
    if (state_last.enable && state_last.address == s2.index) entry2 = state_last.data;
    if (next_last.enable && next_last.address == s2.index) next2 = next_last.data;
    if (prev_last.enable && prev_last.address == s2.index) prev2 = prev_last.data;
    if (head0_last.enable && head0_last.address == s2.head0_slot) head0_data2 = head0_last.data;
    if (head1_last.enable && head1_last.address == s2.head1_slot) head1_data2 = head1_last.data;
  end

  assign insert_head2 = s2.place.level ? head1_data2 : head0_data2;
  assign unlink_head2 = entry2.level ? head1_data2 : head0_data2;
  assign cascade_pop2 = s2.valid && s2.op == OP_CASCADE && head1_data2.valid &&
      head1_data2.index == s2.index;
  assign cascade_applies2 = s2.op != OP_CASCADE || cascade_pop2;

  always_comb begin
    state_write = '0;
    next_write  = '0;
    prev_write  = '0;
    head0_write = '0;
    head1_write = '0;
    fire_push   = 1'b0;
    place_push  = 1'b0;
    if (initializing) begin
      // Clear every timer and every slot head
      state_write = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: '0};
      next_write  = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: '0};
      prev_write  = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: '0};
      head0_write = '{enable: 32'(init_index) < L0_SLOTS, address: slot0_t'(init_index), data: '0};
      head1_write = '{enable: 32'(init_index) < L1_SLOTS, address: slot1_t'(init_index), data: '0};
    end else if (s2.valid && cascade_applies2) begin
      unique case (s2.action)
        ACT_REWRITE: begin
          state_write.enable = 1'b1;
          state_write.address = s2.index;
          state_write.data = entry2;
          state_write.data.armed = !s2.cancel;
          state_write.data.deadline = s2.deadline;
        end
        ACT_INSERT: begin
          // Push onto the head of the target slot
          state_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{
                  armed: 1'b1,
                  linked: 1'b1,
                  level: s2.place.level,
                  label: s2.place.label,
                  deadline: s2.deadline
              }
          };
          next_write = '{enable: 1'b1, address: s2.index, data: insert_head2};
          prev_write = '{
              enable: insert_head2.valid,
              address: insert_head2.index,
              data: s2.index
          };
          if (s2.place.level) begin
            head1_write = '{
                enable: 1'b1,
                address: s2.place.label[L1_W-1:0],
                data: '{valid: 1'b1, index: s2.index}
            };
          end else begin
            head0_write = '{
                enable: 1'b1,
                address: s2.place.label[L0_W-1:0],
                data: '{valid: 1'b1, index: s2.index}
            };
          end
        end
        ACT_UNLINK: begin
          // Take out of the old slot and queue the placement
          state_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{
                  armed: 1'b1,
                  linked: 1'b0,
                  level: entry2.level,
                  label: entry2.label,
                  deadline: s2.deadline
              }
          };
          prev_write = '{enable: next2.valid, address: next2.index, data: prev2};
          place_push = 1'b1;
          if (unlink_head2.valid && unlink_head2.index == s2.index) begin
            if (entry2.level) begin
              head1_write = '{enable: 1'b1, address: entry2.label[L1_W-1:0], data: next2};
            end else begin
              head0_write = '{enable: 1'b1, address: entry2.label[L0_W-1:0], data: next2};
            end
          end else begin
            next_write = '{enable: 1'b1, address: prev2, data: next2};
          end
        end
        ACT_FIRE: begin
          state_write = '{enable: 1'b1, address: s2.index, data: '0};
          fire_push   = 1'b1;
        end
        ACT_DROP: begin
          state_write = '{enable: 1'b1, address: s2.index, data: '0};
        end
        ACT_DEFER: begin
          state_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{
                  armed: 1'b1,
                  linked: 1'b0,
                  level: entry2.level,
                  label: entry2.label,
                  deadline: entry2.deadline
              }
          };
          place_push = 1'b1;
        end
        default: ;
      endcase

      // Pop the cascading slot
      if (cascade_pop2) head1_write = '{enable: 1'b1, address: s2.head1_slot, data: next2};

      // Empty the detached slot
      if (s2.op == OP_DETACH) head0_write = '{enable: 1'b1, address: s2.head0_slot, data: '0};
    end
  end

  // Resolve the cascade pointer
  assign cascade_resolved = s2.valid && (s2.op == OP_CASCADE || s2.op == OP_CASCADE_HEAD);
  assign cascade_result = cascade_pop2 ? next2 : head1_data2;

  // Issue: level-0 walk first, then queued placements, then arms and cascades in turn.
  // An operation waits a cycle behind one on the same timer in stage 1, because
  // stage 1 decides before that operation's writes land.
  assign s1_has_index = s1.valid &&
      (s1.op == OP_ARM || s1.op == OP_PLACE || s1.op == OP_WALK || s1.op == OP_CASCADE);

  // Follow a detached slot straight from the next RAM. Nothing else writes the
  // links of a detached list, so the walk takes one step per cycle.
  assign walk_next = s1.valid && s1.op == OP_WALK ? next1 : walk_pointer;
  assign s1_cascade = s1.valid && s1.op == OP_CASCADE;
  assign s2_cascade = s2.valid && (s2.op == OP_CASCADE || s2.op == OP_CASCADE_HEAD);

  // Follow the cascading list speculatively, restarting from the true head when a pop misses
  always_comb begin
    cascade_next = cascade_pointer;
    if (cascade_resolved && !cascade_pop2) cascade_next = cascade_result;
    else if (s1_cascade) cascade_next = next1;
    else if (cascade_resolved) cascade_next = cascade_result;
  end

  // Enter a new block only after the cascade into it has ended
  assign block_end = &cursor[BLOCK_SHIFT-1:0];
  assign cascade_urgent = !cascade_done && &cursor[BLOCK_SHIFT-1:BLOCK_SHIFT-2];

  assign fire_credit = 32'(fire_level) + 32'(s1.valid && s1.op == OP_WALK) +
      32'(s2.valid && s2.op == OP_WALK) < FIRE_DEPTH;
  assign place_credit = 32'(place_level) +
      32'(s1.valid && (s1.op == OP_ARM || s1.op == OP_CASCADE)) +
      32'(s2.valid && (s2.op == OP_ARM || s2.op == OP_CASCADE)) < PLACE_DEPTH;

  assign walk_request = !initializing && walk_next.valid && fire_credit &&
      !(s1_has_index && s1.index == walk_next.index);
  assign detach_request = !initializing && cursor_due && !walk_next.valid &&
      !(s1.valid && s1.op == OP_DETACH) && !(s2.valid && s2.op == OP_DETACH) &&
      (!block_end || (cascade_done && !s1_cascade && !s2_cascade));
  assign place_request = place_head_valid && !(s1_has_index && s1.index == place_head);
  assign arm_request = arm_head_valid && place_credit &&
      !(s1_has_index && s1.index == index_t'(arm_head.id));
  assign cascade_head_request = !initializing && !cascade_done && cascade_need_head &&
      !(s1.valid && s1.op == OP_CASCADE_HEAD);
  assign cascade_request = !initializing && !cascade_done && !cascade_need_head &&
      !(s1.valid && s1.op == OP_CASCADE_HEAD) && cascade_next.valid && place_credit &&
      !(s1_has_index && s1.index == cascade_next.index);

  always_comb begin
    logic low;
    logic cascade_wants;
    grant_walk    = walk_request;
    grant_detach  = !grant_walk && detach_request;
    grant_place   = !grant_walk && !grant_detach && place_request;
    low           = !grant_walk && !grant_detach && !grant_place;
    cascade_wants = cascade_request || cascade_head_request;
    grant_cascade = low && cascade_wants && (!arm_request || cascade_turn || cascade_urgent);
    grant_arm     = low && arm_request && !grant_cascade;
  end

  always_comb begin
    issue = '0;
    if (grant_walk) begin
      issue.valid = 1'b1;
      issue.op    = OP_WALK;
      issue.index = walk_next.index;
    end else if (grant_detach) begin
      issue.valid       = 1'b1;
      issue.op          = OP_DETACH;
      issue.detach_slot = cursor[L0_W-1:0];
    end else if (grant_place) begin
      issue.valid = 1'b1;
      issue.op    = OP_PLACE;
      issue.index = place_head;
    end else if (grant_arm) begin
      issue.valid         = 1'b1;
      issue.op            = OP_ARM;
      issue.index         = index_t'(arm_head.id);
      issue.cancel        = arm_head.cancel;
      issue.deadline      = arm_head.deadline[DEADLINE_W-1:SLOT_SHIFT];
      issue.place         = place_of(arm_head.deadline[DEADLINE_W-1:SLOT_SHIFT], cursor);
      issue.full_deadline = arm_head.deadline;
    end else if (grant_cascade) begin
      issue.valid = 1'b1;
      issue.op    = cascade_need_head ? OP_CASCADE_HEAD : OP_CASCADE;
      issue.index = cascade_need_head ? '0 : cascade_next.index;
    end
  end

  assign read_enable      = issue.valid && issue.op != OP_DETACH && issue.op != OP_CASCADE_HEAD;
  assign arm_head_ready   = grant_arm;
  assign place_head_ready = grant_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= issue;
    end
  end

  // Cursor, walk and cascade state
  assign cursor_lag = now[DEADLINE_W-1:SLOT_SHIFT] - cursor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor            <= '0;
      cursor_due        <= 1'b0;
      cascade_done      <= 1'b1;
      cascade_need_head <= 1'b0;
      cascade_slot      <= '0;
      cascade_turn      <= 1'b0;
      walk_pointer      <= '0;
      cascade_pointer   <= '0;
    end else if (initializing) begin
      // Start the cursor at the current slot with both levels empty
      cursor       <= now[DEADLINE_W-1:SLOT_SHIFT];
      cascade_done <= 1'b1;
    end else begin
      cursor_due <= !cursor_lag[TICK_W-1] && cursor_lag != '0;

      if (grant_detach) begin
        cursor <= cursor + 1'b1;
        if (block_end) begin
          cascade_slot      <= cursor[BLOCK_SHIFT+:L1_W] + slot1_t'(2);
          cascade_done      <= 1'b0;
          cascade_need_head <= 1'b1;
          cascade_pointer   <= '0;
        end
      end

      if (s2.valid && s2.op == OP_DETACH) begin
        walk_pointer <= head0_data2;
      end else if (s1.valid && s1.op == OP_WALK) begin
        walk_pointer <= next1;
      end

      if (grant_cascade && cascade_need_head) cascade_need_head <= 1'b0;
      if (cascade_resolved || s1_cascade) cascade_pointer <= cascade_next;
      if (cascade_resolved && !cascade_result.valid) cascade_done <= 1'b1;

      if (arm_request && (cascade_request || cascade_head_request) && (grant_arm || grant_cascade))
        cascade_turn <= grant_arm;
    end
  end

  // Placements waiting for a free issue slot
  isz_fifo #(
      .T    (index_t),
      .DEPTH(PLACE_DEPTH)
  ) u_place_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(place_push),
      .s_ready(place_push_ready),
      .s_data (s2.index),
      .m_valid(place_head_valid),
      .m_ready(place_head_ready),
      .m_data (place_head),
      .level  (place_level)
  );

  // Fired timers
  isz_fifo #(
      .T    (isz_pkg::timer_id_t),
      .DEPTH(FIRE_DEPTH)
  ) u_fire_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire_push),
      .s_ready(fire_push_ready),
      .s_data (isz_pkg::timer_id_t'(s2.index)),
      .m_valid(fire_valid),
      .m_ready(fire_ready),
      .m_data (fire_id),
      .level  (fire_level)
  );



`ifndef SYNTHESIS
  logic           shadow_armed   [TIMERS];
  isz_pkg::time_t shadow_deadline[TIMERS];

  // Track what the applied arms and cancels leave armed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TIMERS; i++) shadow_armed[i] <= 1'b0;
    end else if (s2.valid && s2.op == OP_ARM) begin
      shadow_armed[s2.index] <= !s2.cancel;
      if (!s2.cancel) shadow_deadline[s2.index] <= s2.full_deadline;
    end else if (fire_push) begin
      shadow_armed[s2.index] <= 1'b0;
    end
  end

  initial begin
    assert (L0_SLOTS == 1 << L0_W && L1_SLOTS == 1 << L1_W && L0_W >= 3)
    else $error("wheel slot counts must be powers of two");
    assert (CFG.wheel_slot_ns == 1 << SLOT_SHIFT)
    else $error("wheel slot length must be a power of two");
  end

  a_arm_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) arm_ready |-> init_done);

  a_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid && !arm_ready |=> arm_valid &&
      $stable(
      {arm_id, arm_cancel, arm_deadline}
  ));

  a_arm_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> 32'(arm_id) < TIMERS);

  a_fire_held :
  assert property (@(posedge clk) disable iff (!rst_n) fire_valid && !fire_ready |=> fire_valid &&
      $stable(
      fire_id
  ));

  a_fire_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) fire_push |-> shadow_armed[s2.index] &&
      now >= shadow_deadline[s2.index]);

  a_fire_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire_push |-> fire_push_ready);

  a_place_room :
  assert property (@(posedge clk) disable iff (!rst_n) place_push |-> place_push_ready);

  a_walk_in_walked_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s1.valid && s1.op == OP_WALK |->
      entry1.linked && !entry1.level && entry1.label[L0_W:0] == (L0_W + 1)'(cursor - 1'b1));

  a_insert_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) s2.valid && s2.action == ACT_INSERT &&
      (s2.op == OP_ARM || s2.op == OP_PLACE) |-> !entry2.linked);

  a_cursor_in_cascaded_block :
  assert property (@(posedge clk) disable iff (!rst_n) grant_detach && block_end |-> cascade_done);
`endif

endmodule
