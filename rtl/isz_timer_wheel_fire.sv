// Timer wheel fire walk

module isz_timer_wheel_fire #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int INIT_W = 13,
    parameter type index_t = logic,
    parameter type label_t = logic,
    parameter type link_t = logic,
    parameter type view_t = logic,
    parameter type link_write_t = logic,
    parameter type view_write_t = logic,
    parameter type mark_write_t = logic,
    parameter type list_t = logic
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     initializing,
    input  logic        [INIT_W-1:0] init_index,
    input  label_t                   cursor_label,
    input  logic                     list_push,
    input  list_t                    list_data,
    output logic                     list_room,
    output label_t                   floor_label,
    input  view_write_t              view_write,
    input  link_write_t              next_write,
    input  logic        [       1:0] update_busy,
    input  index_t      [       1:0] update_index,
    output logic        [       2:0] walk_busy,
    output index_t      [       2:0] walk_index,
    output mark_write_t              mark_write,
    output logic                     walk_place_valid,
    input  logic                     walk_place_ready,
    output index_t                   walk_place_index,
    output logic                     fire_valid,
    input  logic                     fire_ready,
    output isz_pkg::timer_id_t       fire_id
);

  localparam int TIMERS = isz_pkg::timer_count(CFG);
  localparam int LIST_DEPTH = 4;
  localparam int FIRE_DEPTH = 4;
  localparam int PLACE_DEPTH = 4;

  // Macros from 1,024 bits up, as in the store
  localparam int MACRO_MIN_BITS = 512;

  typedef enum logic [1:0] {
    WALK_DROP  = 2'd0,
    WALK_FIRE  = 2'd1,
    WALK_PLACE = 2'd2
  } walk_e;

  typedef struct packed {
    logic   valid;
    index_t index;
  } stage1_t;

  typedef struct packed {
    logic   valid;
    index_t index;
    walk_e  action;
    logic   toggle;
  } stage2_t;

  stage1_t                                  s1;
  view_write_t                              view_write_late;
  link_write_t                              next_write_late;
  stage2_t                                  s2;
  view_t                                    view_rdata;
  link_t                                    next_rdata;
  link_t                                    pointer;
  link_t                                    walk_next;
  label_t                                   walk_label;
  walk_e                                    action1;

  logic                                     list_valid;
  logic                                     list_pop;
  list_t                                    list_head;
  logic         [ $clog2(LIST_DEPTH+1)-1:0] list_level;
  logic                                     list_push_ready;

  logic                                     from_list;
  index_t                                   candidate;
  logic                                     candidate_valid;
  logic                                     conflict;
  logic                                     credit;
  logic                                     issue;

  logic                                     fire_push;
  logic                                     fire_push_ready;
  logic         [ $clog2(FIRE_DEPTH+1)-1:0] fire_level;
  logic                                     place_push;
  logic                                     place_push_ready;
  logic         [$clog2(PLACE_DEPTH+1)-1:0] place_level;

  // Lists detached ahead of the walk
  isz_fifo #(
      .T    (list_t),
      .DEPTH(LIST_DEPTH)
  ) u_list_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(list_push),
      .s_ready(list_push_ready),
      .s_data (list_data),
      .m_valid(list_valid),
      .m_ready(list_pop),
      .m_data (list_head),
      .level  (list_level)
  );

  // One detach may be on its way into the FIFO
  assign list_room = 32'(list_level) <= LIST_DEPTH - 2;

  // Register the writes of the walk copies, so the update pipeline's write
  // logic does not also drive the wide write nets of these RAMs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_write_late <= '0;
      next_write_late <= '0;
    end else begin
      view_write_late <= view_write;
      next_write_late <= next_write;
    end
  end

  // Walk copies of the timer view and the next links, written a cycle after the update's own copies
  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         ($bits(view_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_view_ram (
      .clk  (clk),
      .re   (issue),
      .raddr(candidate),
      .rdata(view_rdata),
      .we   (view_write_late.enable),
      .waddr(view_write_late.address),
      .wdata(view_write_late.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         ($bits(link_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_next_ram (
      .clk  (clk),
      .re   (issue),
      .raddr(candidate),
      .rdata(next_rdata),
      .we   (next_write_late.enable),
      .waddr(next_write_late.address),
      .wdata(next_write_late.data)
  );

  // Pick the next timer of the list, else the head of the next list
  assign walk_next       = s1.valid ? next_rdata : pointer;
  assign from_list       = !walk_next.valid && list_valid;
  assign candidate       = walk_next.valid ? walk_next.index : list_head.head;
  assign candidate_valid = walk_next.valid || list_valid;

  // Wait for an update of the same timer to land, and for room in both output FIFOs
  always_comb begin
    conflict = view_write_late.enable && view_write_late.address == candidate;
    for (int i = 0; i < 2; i++) begin
      if (update_busy[i] && update_index[i] == candidate) conflict = 1'b1;
    end
  end

  assign credit = 32'(fire_level) + 32'(s1.valid) + 32'(s2.valid) < FIRE_DEPTH &&
      32'(place_level) + 32'(s1.valid) + 32'(s2.valid) < PLACE_DEPTH;
  assign issue = !initializing && candidate_valid && credit && !conflict;
  assign list_pop = issue && from_list;

  // Timers of lists not yet walked count as earlier than any new placement
  always_comb begin
    if (walk_next.valid) floor_label = walk_label;
    else if (list_valid) floor_label = list_head.label;
    else floor_label = cursor_label;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1         <= '0;
      pointer    <= '0;
      walk_label <= '0;
    end else if (initializing) begin
      s1      <= '0;
      pointer <= '0;
    end else begin
      s1 <= '{valid: issue, index: candidate};
      if (s1.valid) pointer <= next_rdata;
      if (list_pop) walk_label <= list_head.label;
    end
  end

  // Stage 1: fire what is due, hand back what was moved later
  always_comb begin
    if (!view_rdata.armed) action1 = WALK_DROP;
    else if (view_rdata.due) action1 = WALK_FIRE;
    else action1 = WALK_PLACE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2.valid  <= s1.valid;
      s2.index  <= s1.index;
      s2.action <= action1;
      s2.toggle <= view_rdata.toggle;
    end
  end

  // Stage 2: take the timer out of its list
  always_comb begin
    if (initializing) begin
      mark_write = '{enable: 32'(init_index) < TIMERS, address: index_t'(init_index), data: 1'b0};
    end else begin
      mark_write = '{enable: s2.valid, address: s2.index, data: s2.toggle};
    end
  end

  assign fire_push  = s2.valid && s2.action == WALK_FIRE;
  assign place_push = s2.valid && s2.action == WALK_PLACE;

  assign walk_busy  = {s2.valid, s1.valid, issue};
  assign walk_index = {s2.index, s1.index, candidate};

  // Moved timers for the update pipeline to place
  isz_fifo #(
      .T    (index_t),
      .DEPTH(PLACE_DEPTH)
  ) u_place_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(place_push),
      .s_ready(place_push_ready),
      .s_data (s2.index),
      .m_valid(walk_place_valid),
      .m_ready(walk_place_ready),
      .m_data (walk_place_index),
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
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      list_push |-> list_push_ready);

  a_fire_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fire_push |-> fire_push_ready);

  a_place_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      place_push |-> place_push_ready);

  a_walk_apart_from_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1.valid |->
      !(update_busy[0] && update_index[0] == s1.index) &&
      !(update_busy[1] && update_index[1] == s1.index));

  a_no_walk_during_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) initializing |-> !issue);
`endif

endmodule
