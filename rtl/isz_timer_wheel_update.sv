// Timer wheel update pipeline

module isz_timer_wheel_update #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int INIT_W = 13,
    parameter int DEADLINE_W = 40,
    parameter type index_t = logic,
    parameter type tick_t = logic,
    parameter type label_t = logic,
    parameter type link_t = logic,
    parameter type entry_t = logic,
    parameter type view_t = logic,
    parameter type link_write_t = logic,
    parameter type view_write_t = logic,
    parameter type mark_write_t = logic,
    parameter type list_t = logic,
    parameter type arm_t = logic,
    localparam int L1_W = $clog2(CFG.wheel_l1_slots)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       initializing,
    input  logic        [  INIT_W-1:0] init_index,
    input  tick_t                      now_tick,
    input  logic                       arm_valid,
    output logic                       arm_ready,
    input  arm_t                       arm,
    input  logic                       walk_place_valid,
    output logic                       walk_place_ready,
    input  index_t                     walk_place_index,
    input  logic        [         2:0] walk_busy,
    input  index_t      [         2:0] walk_index,
    input  label_t                     floor_label,
    input  logic                       list_room,
    input  mark_write_t                mark_write,
    output tick_t                      cursor,
    output logic                       list_push,
    output list_t                      list_data,
    output logic        [         1:0] update_busy,
    output index_t      [         1:0] update_index,
    output view_write_t                view_write,
    output link_write_t                next_write,
    input  logic                       cascade_done,
    input  logic                       cascade_need_head,
    input  logic        [    L1_W-1:0] cascade_slot,
    input  link_t                      cascade_next,
    input  logic                       cascade_first,
    output logic                       cascade_start,
    output logic                       cascade_issue,
    output logic                       cascade_head_issue,
    output logic                       cascade_s1_step,
    output link_t                      cascade_s1_next,
    output logic                       cascade_s2_resolved,
    output logic                       cascade_s2_pop,
    output link_t                      cascade_s2_result,
    output logic                       cascade_arm_waiting
);

  localparam int TIMERS = isz_pkg::timer_count(CFG);
  localparam int L0_SLOTS = CFG.wheel_l0_slots;
  localparam int L1_SLOTS = CFG.wheel_l1_slots;
  localparam int L0_W = $clog2(L0_SLOTS);
  localparam int SLOT_SHIFT = $clog2(CFG.wheel_slot_ns);
  localparam int BLOCK_SHIFT = L0_W - 1;
  localparam int TICK_W = $bits(tick_t);
  localparam int BLOCK_W = TICK_W - BLOCK_SHIFT;
  localparam int LABEL_W = $bits(label_t);
  localparam int PLACE_DEPTH = 4;

  // An arm waits behind at most this many cascade steps in a row, so an
  // accepted arm lands in tens of nanoseconds even while a large cascade is behind
  localparam int ARM_WAIT_MAX = 16;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [L0_W-1:0] slot0_t;
  typedef logic [L1_W-1:0] slot1_t;

  typedef struct packed {
    logic   past;
    logic   level;
    label_t label;
  } place_t;

  typedef enum logic [2:0] {
    OP_NONE         = 3'd0,
    OP_ARM          = 3'd1,
    OP_PLACE        = 3'd2,
    OP_DETACH       = 3'd3,
    OP_CASCADE_HEAD = 3'd4,
    OP_CASCADE      = 3'd5
  } op_e;

  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_REWRITE = 3'd1,
    ACT_INSERT  = 3'd2,
    ACT_UNLINK  = 3'd3,
    ACT_DROP    = 3'd4,
    ACT_DEFER   = 3'd5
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
    logic           due;
    logic           mark;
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
  function automatic place_t place_of(tick_t deadline, tick_t from);
    tick_t  difference;
    block_t block;
    block_t from_block;
    block_t block_difference;
    place_t place;
    difference = deadline - from;
    block = deadline[TICK_W-1:BLOCK_SHIFT];
    from_block = from[TICK_W-1:BLOCK_SHIFT];
    block_difference = block - from_block;
    place = '0;
    place.past = difference[TICK_W-1];
    if (place.past) begin
      place.label = LABEL_W'(from[L0_W:0]);
    end else if (block_difference <= block_t'(1)) begin
      place.label = LABEL_W'(deadline[L0_W:0]);
    end else if (block_difference <= block_t'(L1_SLOTS)) begin
      place.level = 1'b1;
      place.label = LABEL_W'(block[L1_W:0]);
    end else begin
      // Park a deadline beyond the level-1 span in the last slot
      place.level = 1'b1;
      place.label = LABEL_W'({~from_block[L1_W], from_block[L1_W-1:0]});
    end
    return place;
  endfunction

  // Whether a new slot comes up before the one a linked timer sits in. Level-0
  // offsets count from the slot below the oldest list the fire walk has not
  // finished, so a timer in a detached list is only rewritten and the walk
  // places it.
  function automatic logic earlier(logic new_level, label_t new_label, logic old_level,
                                   label_t old_label, logic [L0_W:0] floor_tick,
                                   logic [L1_W:0] cursor_block);
    logic [L0_W:0] new_offset;
    logic [L0_W:0] old_offset;
    logic [L1_W:0] new_block_offset;
    logic [L1_W:0] old_block_offset;
    new_offset = new_label[L0_W:0] - floor_tick + 1'b1;
    old_offset = old_label[L0_W:0] - floor_tick + 1'b1;
    new_block_offset = new_label[L1_W:0] - cursor_block;
    old_block_offset = old_label[L1_W:0] - cursor_block;
    if (!new_level) return old_level || new_offset < old_offset;
    return old_level && new_block_offset < old_block_offset;
  endfunction

  tick_t        cursor_lag;
  logic         cursor_due;
  logic         block_end;
  label_t       walk_lag;

  stage1_t      s1;
  stage2_t      s2;
  stage1_t      issue;

  logic         place_push;
  logic         place_push_ready;
  logic         place_head_valid;
  logic         place_head_ready;
  index_t       place_head;
  logic [$clog2(PLACE_DEPTH+1)-1:0] place_level;

  entry_t       state_rdata;
  link_t        next_rdata;
  index_t       prev_rdata;
  logic         mark_rdata;
  link_t        head0_rdata;
  link_t        head1_rdata;

  logic         read_enable;
  entry_write_t state_write;
  prev_write_t  prev_write;
  head0_write_t head0_write;
  head1_write_t head1_write;
  entry_write_t state_last;
  link_write_t  next_last;
  prev_write_t  prev_last;
  head0_write_t head0_last;
  head1_write_t head1_last;

  logic         head0_read;
  slot0_t       head0_slot;
  logic         head1_read;
  slot1_t       head1_slot;

  entry_t       entry1;
  link_t        next1;
  index_t       prev1;
  logic         live1;
  place_t       entry_place1;
  action_e      action1;
  place_t       place1;
  tick_t        deadline1;
  logic         due1;

  entry_t       entry2;
  link_t        next2;
  index_t       prev2;
  link_t        head0_data2;
  link_t        head1_data2;
  link_t        insert_head2;
  link_t        unlink_head2;
  logic         cascade_applies2;
  logic         cascade_pop2;

  logic         s1_has_index;
  logic         s1_cascade;
  logic         s2_cascade;
  logic         detach_request;
  logic         walk_place_request;
  logic         place_request;
  logic         arm_request;
  logic         cascade_head_request;
  logic         cascade_request;
  logic         place_credit;
  logic         grant_detach;
  logic         grant_walk_place;
  logic         grant_place;
  logic         grant_arm;
  logic         grant_cascade;
  logic [$clog2(ARM_WAIT_MAX+1)-1:0] arm_wait;
  logic         arm_starved;

  // Whether a timer is held by an operation that has not landed yet
  function automatic logic held(index_t index);
    logic found;
    found = s1_has_index && s1.index == index;
    for (int i = 0; i < 3; i++) begin
      if (walk_busy[i] && walk_index[i] == index) found = 1'b1;
    end
    return found;
  endfunction

  // Timer and slot-head RAMs
  isz_timer_wheel_store #(
      .CFG          (CFG),
      .index_t      (index_t),
      .link_t       (link_t),
      .entry_t      (entry_t),
      .link_write_t (link_write_t),
      .mark_write_t (mark_write_t),
      .entry_write_t(entry_write_t),
      .prev_write_t (prev_write_t),
      .head0_write_t(head0_write_t),
      .head1_write_t(head1_write_t)
  ) u_store (
      .clk        (clk),
      .read_enable(read_enable),
      .read_index (issue.index),
      .head0_read (head0_read),
      .head0_slot (head0_slot),
      .head1_read (head1_read),
      .head1_slot (head1_slot),
      .state_write(state_write),
      .next_write (next_write),
      .prev_write (prev_write),
      .mark_write (mark_write),
      .head0_write(head0_write),
      .head1_write(head1_write),
      .state_rdata(state_rdata),
      .next_rdata (next_rdata),
      .prev_rdata (prev_rdata),
      .mark_rdata (mark_rdata),
      .head0_rdata(head0_rdata),
      .head1_rdata(head1_rdata)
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

  assign live1 = entry1.linked && entry1.toggle != mark_rdata;
  assign entry_place1 = place_of(entry1.deadline, cursor);

  always_comb begin
    action1    = ACT_NONE;
    place1     = entry_place1;
    deadline1  = entry1.deadline;
    due1       = 1'b1;
    head0_read = 1'b0;
    head0_slot = entry_place1.label[L0_W-1:0];
    head1_read = 1'b0;
    head1_slot = entry_place1.label[L1_W-1:0];
    if (s1.valid) begin
      unique case (s1.op)
        OP_ARM: begin
          place1 = s1.place;
          if (!s1.cancel) deadline1 = s1.deadline;
          due1 = s1.place.past || (!s1.place.level && s1.place.label == entry1.label);
          if (s1.cancel || (live1 && !earlier(
                  s1.place.level,
                  s1.place.label,
                  entry1.level,
                  entry1.label,
                  floor_label[L0_W:0],
                  cursor[BLOCK_SHIFT+:L1_W+1]
              ))) begin
            action1 = ACT_REWRITE;
          end else if (!live1) begin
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
          if (entry1.armed && !live1) begin
            action1    = ACT_INSERT;
            head0_read = !entry_place1.level;
            head1_read = entry_place1.level;
          end
        end
        OP_DETACH: begin
          head0_read = 1'b1;
          head0_slot = s1.detach_slot;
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
      s2.place         <= s1.op == OP_DETACH ? s1.place : place1;
      s2.due           <= due1;
      s2.mark          <= mark_rdata;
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
    view_write  = '0;
    next_write  = '0;
    prev_write  = '0;
    head0_write = '0;
    head1_write = '0;
    place_push  = 1'b0;
    if (initializing) begin
      // Clear every timer and every slot head
      state_write = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: '0};
      view_write  = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: '0};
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
          view_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{armed: !s2.cancel, toggle: entry2.toggle, due: s2.due}
          };
        end
        ACT_INSERT: begin
          // Push onto the head of the target slot, with a toggle apart from the mark
          state_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{
                  armed: 1'b1,
                  linked: 1'b1,
                  toggle: !s2.mark,
                  level: s2.place.level,
                  label: s2.place.label,
                  deadline: s2.deadline
              }
          };
          view_write = '{
              enable: 1'b1,
              address: s2.index,
              data: '{armed: 1'b1, toggle: !s2.mark, due: 1'b1}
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
          state_write.enable = 1'b1;
          state_write.address = s2.index;
          state_write.data = entry2;
          state_write.data.armed = 1'b1;
          state_write.data.linked = 1'b0;
          state_write.data.deadline = s2.deadline;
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
        ACT_DROP: begin
          state_write = '{enable: 1'b1, address: s2.index, data: '0};
        end
        ACT_DEFER: begin
          state_write.enable = 1'b1;
          state_write.address = s2.index;
          state_write.data = entry2;
          state_write.data.linked = 1'b0;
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

  // Hand the detached list to the fire walk
  assign list_push = !initializing && s2.valid && s2.op == OP_DETACH && head0_data2.valid;
  assign list_data = '{head: head0_data2.index, label: s2.place.label};

  // Cascade results
  assign cascade_s1_step     = s1_cascade;
  assign cascade_s1_next     = next1;
  assign cascade_s2_resolved = s2_cascade;
  assign cascade_s2_pop      = cascade_pop2;
  assign cascade_s2_result   = cascade_pop2 ? next2 : head1_data2;

  // Issue: detaches first, then queued placements, then arms and cascades in turn.
  // An operation waits a cycle behind one on the same timer in stage 1, because
  // stage 1 decides before that operation's writes land, and waits while the
  // fire walk holds the timer.
  assign s1_has_index = s1.valid && (s1.op == OP_ARM || s1.op == OP_PLACE || s1.op == OP_CASCADE);
  assign s1_cascade = s1.valid && s1.op == OP_CASCADE;
  assign s2_cascade = s2.valid && (s2.op == OP_CASCADE || s2.op == OP_CASCADE_HEAD);

  assign update_busy[0]  = s1_has_index;
  assign update_index[0] = s1.index;
  assign update_busy[1]  = s2.valid && (s2.op == OP_ARM || s2.op == OP_PLACE || s2.op == OP_CASCADE);
  assign update_index[1] = s2.index;

  // Enter a new block only after the cascade into it has ended
  assign block_end = &cursor[BLOCK_SHIFT-1:0];

  assign place_credit = 32'(place_level) +
      32'(s1.valid && (s1.op == OP_ARM || s1.op == OP_CASCADE)) +
      32'(s2.valid && (s2.op == OP_ARM || s2.op == OP_CASCADE)) < PLACE_DEPTH;

  // Keep the cursor within half a level of the walk, so level-0 offsets stay in range
  assign walk_lag = LABEL_W'(cursor[L0_W:0]) - floor_label;

  assign detach_request = !initializing && cursor_due && list_room &&
      32'(walk_lag[L0_W:0]) < L0_SLOTS / 2 &&
      !(s1.valid && s1.op == OP_DETACH) && !(s2.valid && s2.op == OP_DETACH) &&
      (!block_end || (cascade_done && !s1_cascade && !s2_cascade));
  assign walk_place_request = walk_place_valid && !held(walk_place_index);
  assign place_request = place_head_valid && !held(place_head);
  assign arm_request = arm_valid && place_credit && !held(index_t'(arm.id));
  assign cascade_head_request = !initializing && !cascade_done && cascade_need_head &&
      !(s1.valid && s1.op == OP_CASCADE_HEAD);
  assign cascade_request = !initializing && !cascade_done && !cascade_need_head &&
      !(s1.valid && s1.op == OP_CASCADE_HEAD) && cascade_next.valid && place_credit &&
      !held(cascade_next.index);

  always_comb begin
    logic low;
    logic cascade_wants;
    grant_detach     = detach_request;
    grant_walk_place = !grant_detach && walk_place_request;
    grant_place      = !grant_detach && !grant_walk_place && place_request;
    low              = !grant_detach && !grant_walk_place && !grant_place;
    cascade_wants    = cascade_request || cascade_head_request;
    grant_cascade    = low && cascade_wants && (!arm_request || (cascade_first && !arm_starved));
    grant_arm        = low && arm_request && !grant_cascade;
    cascade_arm_waiting = arm_request && cascade_wants && (grant_arm || grant_cascade);
  end

  always_comb begin
    issue = '0;
    if (grant_detach) begin
      issue.valid       = 1'b1;
      issue.op          = OP_DETACH;
      issue.detach_slot = cursor[L0_W-1:0];
      issue.place.label = LABEL_W'(cursor[L0_W:0]);
    end else if (grant_walk_place) begin
      issue.valid = 1'b1;
      issue.op    = OP_PLACE;
      issue.index = walk_place_index;
    end else if (grant_place) begin
      issue.valid = 1'b1;
      issue.op    = OP_PLACE;
      issue.index = place_head;
    end else if (grant_arm) begin
      issue.valid         = 1'b1;
      issue.op            = OP_ARM;
      issue.index         = index_t'(arm.id);
      issue.cancel        = arm.cancel;
      issue.deadline      = arm.deadline[DEADLINE_W-1:SLOT_SHIFT];
      issue.place         = place_of(arm.deadline[DEADLINE_W-1:SLOT_SHIFT], cursor);
      issue.full_deadline = arm.deadline;
    end else if (grant_cascade) begin
      issue.valid = 1'b1;
      issue.op    = cascade_need_head ? OP_CASCADE_HEAD : OP_CASCADE;
      issue.index = cascade_need_head ? '0 : cascade_next.index;
    end
  end

  assign read_enable        = issue.valid && issue.op != OP_DETACH && issue.op != OP_CASCADE_HEAD;
  assign arm_ready          = grant_arm;
  assign walk_place_ready   = grant_walk_place;
  assign place_head_ready   = grant_place;
  assign cascade_issue      = grant_cascade;
  assign cascade_head_issue = grant_cascade && cascade_need_head;
  assign cascade_start      = grant_detach && block_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= issue;
    end
  end

  // Count the cascade steps that an arm has waited behind
  assign arm_starved = 32'(arm_wait) >= ARM_WAIT_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_wait <= '0;
    end else if (grant_arm || !arm_valid) begin
      arm_wait <= '0;
    end else if (grant_cascade && arm_request && !arm_starved) begin
      arm_wait <= arm_wait + 1'b1;
    end
  end

  // Cursor
  assign cursor_lag = now_tick - cursor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor     <= '0;
      cursor_due <= 1'b0;
    end else if (initializing) begin
      // Start the cursor at the current slot with both levels empty
      cursor     <= now_tick;
      cursor_due <= 1'b0;
    end else begin
      cursor_due <= !cursor_lag[TICK_W-1] && cursor_lag != '0;
      if (grant_detach) cursor <= cursor + 1'b1;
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

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic arm_applied;

  assign arm_applied = s2.valid && s2.op == OP_ARM;

  a_place_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      place_push |-> place_push_ready);

  a_insert_not_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s2.valid && s2.action == ACT_INSERT &&
      (s2.op == OP_ARM || s2.op == OP_PLACE) |-> !(entry2.linked && entry2.toggle != s2.mark));

  a_cursor_in_cascaded_block :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_detach && block_end |-> cascade_done);

  a_update_apart_from_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_has_index |->
      !(walk_busy[1] && walk_index[1] == s1.index) && !(walk_busy[2] && walk_index[2] == s1.index));
`endif

endmodule
