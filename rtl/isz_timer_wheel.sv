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

  // Deadlines are kept as 40-bit ns with the bits below a slot dropped,
  // because a slot is walked only after it has fully passed. Every comparison
  // is serial, so a deadline must lie within 2^39 ns (about 9 minutes) of now.
  localparam int DEADLINE_W = 40;
  localparam int TICK_W = DEADLINE_W - SLOT_SHIFT;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [LABEL_W-1:0] label_t;

  typedef struct packed {
    logic   valid;
    index_t index;
  } link_t;

  // A level-0 label is the slot tick modulo twice the level size and a level-1
  // label is the block number modulo twice the level size, so a slot that is
  // being walked is told apart from the same slot one turn later. A linked
  // timer is still in its list only while its toggle differs from its mark,
  // which the fire walk sets to the toggle when it takes the timer out.
  typedef struct packed {
    logic   armed;
    logic   linked;
    logic   toggle;
    logic   level;
    label_t label;
    tick_t  deadline;
  } entry_t;

  // What the fire walk needs of a level-0 timer
  typedef struct packed {
    logic armed;
    logic toggle;
    logic due;
  } view_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    link_t  data;
  } link_write_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    view_t  data;
  } view_write_t;

  typedef struct packed {
    logic   enable;
    index_t address;
    logic   data;
  } mark_write_t;

  // A detached level-0 list and its slot
  typedef struct packed {
    index_t head;
    label_t label;
  } list_t;

  typedef struct packed {
    isz_pkg::timer_id_t id;
    logic               cancel;
    isz_pkg::time_t     deadline;
  } arm_t;

  logic                 initializing;
  logic    [INIT_W-1:0] init_index;

  logic                 arm_in_valid;
  logic                 arm_in_ready;
  arm_t                 arm_in;
  logic                 arm_head_valid;
  logic                 arm_head_ready;
  arm_t                 arm_head;

  // Only the slot and block bits of the cursor leave the update pipeline
  /* verilator lint_off UNUSEDSIGNAL */
  tick_t                cursor;
  /* verilator lint_on UNUSEDSIGNAL */
  label_t               floor_label;
  logic                 list_push;
  list_t                list_data;
  logic                 list_room;

  logic                 walk_place_valid;
  logic                 walk_place_ready;
  index_t               walk_place_index;
  logic         [2:0]   walk_busy;
  index_t       [2:0]   walk_index;
  logic         [1:0]   update_busy;
  index_t       [1:0]   update_index;

  view_write_t          view_write;
  link_write_t          next_write;
  mark_write_t          mark_write;

  logic                 cascade_start;
  logic                 cascade_issue;
  logic                 cascade_head_issue;
  logic                 cascade_s1_step;
  link_t                cascade_s1_next;
  logic                 cascade_s2_resolved;
  logic                 cascade_s2_pop;
  link_t                cascade_s2_result;
  logic                 cascade_arm_waiting;
  logic                 cascade_done;
  logic                 cascade_need_head;
  logic    [L1_W-1:0]   cascade_slot;
  link_t                cascade_next;
  logic                 cascade_first;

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

  // Arms, cancels, placements, detaches and cascade steps
  isz_timer_wheel_update #(
      .CFG         (CFG),
      .INIT_W      (INIT_W),
      .DEADLINE_W  (DEADLINE_W),
      .index_t     (index_t),
      .tick_t      (tick_t),
      .label_t     (label_t),
      .link_t      (link_t),
      .entry_t     (entry_t),
      .view_t      (view_t),
      .link_write_t(link_write_t),
      .view_write_t(view_write_t),
      .mark_write_t(mark_write_t),
      .list_t      (list_t),
      .arm_t       (arm_t)
  ) u_update (
      .clk                (clk),
      .rst_n              (rst_n),
      .initializing       (initializing),
      .init_index         (init_index),
      .now_tick           (now[DEADLINE_W-1:SLOT_SHIFT]),
      .arm_valid          (arm_head_valid),
      .arm_ready          (arm_head_ready),
      .arm                (arm_head),
      .walk_place_valid   (walk_place_valid),
      .walk_place_ready   (walk_place_ready),
      .walk_place_index   (walk_place_index),
      .walk_busy          (walk_busy),
      .walk_index         (walk_index),
      .floor_label        (floor_label),
      .list_room          (list_room),
      .mark_write         (mark_write),
      .cursor             (cursor),
      .list_push          (list_push),
      .list_data          (list_data),
      .update_busy        (update_busy),
      .update_index       (update_index),
      .view_write         (view_write),
      .next_write         (next_write),
      .cascade_done       (cascade_done),
      .cascade_need_head  (cascade_need_head),
      .cascade_slot       (cascade_slot),
      .cascade_next       (cascade_next),
      .cascade_first      (cascade_first),
      .cascade_start      (cascade_start),
      .cascade_issue      (cascade_issue),
      .cascade_head_issue (cascade_head_issue),
      .cascade_s1_step    (cascade_s1_step),
      .cascade_s1_next    (cascade_s1_next),
      .cascade_s2_resolved(cascade_s2_resolved),
      .cascade_s2_pop     (cascade_s2_pop),
      .cascade_s2_result  (cascade_s2_result),
      .cascade_arm_waiting(cascade_arm_waiting)
  );

  // Level-1 slot moving down into level 0
  isz_timer_wheel_cascade #(
      .CFG   (CFG),
      .link_t(link_t)
  ) u_cascade (
      .clk         (clk),
      .rst_n       (rst_n),
      .initializing(initializing),
      .cursor_quarter(cursor[BLOCK_SHIFT-1:BLOCK_SHIFT-2]),
      .cursor_block  (cursor[BLOCK_SHIFT+:L1_W]),
      .start       (cascade_start),
      .issue       (cascade_issue),
      .head_issue  (cascade_head_issue),
      .s1_step     (cascade_s1_step),
      .s1_next     (cascade_s1_next),
      .s2_resolved (cascade_s2_resolved),
      .s2_pop      (cascade_s2_pop),
      .s2_result   (cascade_s2_result),
      .arm_waiting (cascade_arm_waiting),
      .done        (cascade_done),
      .need_head   (cascade_need_head),
      .slot        (cascade_slot),
      .next        (cascade_next),
      .first       (cascade_first)
  );

  // Walk of detached level-0 lists
  isz_timer_wheel_fire #(
      .CFG         (CFG),
      .INIT_W      (INIT_W),
      .index_t     (index_t),
      .label_t     (label_t),
      .link_t      (link_t),
      .view_t      (view_t),
      .link_write_t(link_write_t),
      .view_write_t(view_write_t),
      .mark_write_t(mark_write_t),
      .list_t      (list_t)
  ) u_fire (
      .clk             (clk),
      .rst_n           (rst_n),
      .initializing    (initializing),
      .init_index      (init_index),
      .cursor_label    (label_t'(cursor)),
      .list_push       (list_push),
      .list_data       (list_data),
      .list_room       (list_room),
      .floor_label     (floor_label),
      .view_write      (view_write),
      .next_write      (next_write),
      .update_busy     (update_busy),
      .update_index    (update_index),
      .walk_busy       (walk_busy),
      .walk_index      (walk_index),
      .mark_write      (mark_write),
      .walk_place_valid(walk_place_valid),
      .walk_place_ready(walk_place_ready),
      .walk_place_index(walk_place_index),
      .fire_valid      (fire_valid),
      .fire_ready      (fire_ready),
      .fire_id         (fire_id)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic           shadow_armed   [TIMERS];
  isz_pkg::time_t shadow_deadline[TIMERS];
  logic           arm_applied;
  logic           fire_push;
  index_t         fire_index;

  assign arm_applied = u_update.arm_applied;
  assign fire_push   = u_fire.fire_push;
  assign fire_index  = u_fire.s2.index;

  // Track what the applied arms and cancels leave armed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TIMERS; i++) shadow_armed[i] <= 1'b0;
    end else begin
      if (fire_push) shadow_armed[fire_index] <= 1'b0;
      if (arm_applied) begin
        shadow_armed[u_update.s2.index] <= !u_update.s2.cancel;
        if (!u_update.s2.cancel) shadow_deadline[u_update.s2.index] <= u_update.s2.full_deadline;
      end
    end
  end

  initial begin
    assert (L0_SLOTS == 1 << L0_W && L1_SLOTS == 1 << L1_W && L0_W >= 3)
    else $error("wheel slot counts must be powers of two");
    assert (CFG.wheel_slot_ns == 1 << SLOT_SHIFT)
    else $error("wheel slot length must be a power of two");
  end

  a_arm_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arm_ready |-> init_done);

  a_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_valid && !arm_ready |=> arm_valid &&
      $stable(
      {arm_id, arm_cancel, arm_deadline}
  ));

  a_arm_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_valid |-> 32'(arm_id) < TIMERS);

  a_fire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fire_valid && !fire_ready |=> fire_valid &&
      $stable(
      fire_id
  ));

  a_fire_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fire_push |-> shadow_armed[fire_index] &&
      now >= shadow_deadline[fire_index]);

  a_fire_and_arm_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire_push && arm_applied |->
      fire_index != u_update.s2.index);
`endif

endmodule
