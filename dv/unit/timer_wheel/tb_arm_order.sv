// Timer request order testbench top

module tb_arm_order #(
    parameter int CONNS = 64,
    parameter int L0_SLOTS = 64,
    parameter int L1_SLOTS = 16,
    localparam int SOURCES = 4,
    localparam int QUEUE_DEPTH = 8
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    output isz_pkg::time_t                        now,
    output logic                                  init_done,
    input  logic               [     SOURCES-1:0] push_valid,
    input  isz_pkg::timer_id_t [     SOURCES-1:0] push_id,
    input  logic               [     SOURCES-1:0] push_cancel,
    input  isz_pkg::time_t     [     SOURCES-1:0] push_deadline,
    output logic               [     SOURCES-1:0] push_room,
    input  logic                                  hold_wheel,
    output logic                                  wheel_take,
    output isz_pkg::timer_id_t                    wheel_arm_id,
    output logic                                  wheel_arm_cancel,
    output isz_pkg::time_t                        wheel_arm_deadline,
    output logic                                  fire_valid,
    input  logic                                  fire_ready,
    output isz_pkg::timer_id_t                    fire_id
);

  localparam isz_pkg::cfg_t CFG = '{
      conns: CONNS,
      data_window: isz_pkg::CFG_DEFAULT.data_window,
      req_window: isz_pkg::CFG_DEFAULT.req_window,
      pool_per_conn: isz_pkg::CFG_DEFAULT.pool_per_conn,
      timers_per_conn: isz_pkg::CFG_DEFAULT.timers_per_conn,
      ctx_slices: isz_pkg::CFG_DEFAULT.ctx_slices,
      cache_lines: isz_pkg::CFG_DEFAULT.cache_lines,
      ctx_banks: isz_pkg::CFG_DEFAULT.ctx_banks,
      cal_slots: isz_pkg::CFG_DEFAULT.cal_slots,
      cal_slot_ns: isz_pkg::CFG_DEFAULT.cal_slot_ns,
      wheel_l0_slots: L0_SLOTS,
      wheel_l1_slots: L1_SLOTS,
      wheel_slot_ns: isz_pkg::CFG_DEFAULT.wheel_slot_ns
  };

  logic [63:0] half_ns;

  // Advance time by 2.5 ns a cycle, a 400 MHz clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_ns <= '0;
    else half_ns <= half_ns + 64'd5;
  end

  assign now = 64'd1_000_000 + (half_ns >> 1);

  // Queue each source's requests as the units do, stamped as they are pushed
  isz_pkg::order_t                order;
  logic            [SOURCES-1:0] queue_valid;
  logic            [SOURCES-1:0] queue_ready;
  isz_pkg::arm_t   [SOURCES-1:0] queue_head;
  isz_pkg::arm_t   [SOURCES-1:0] queue_in;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign queue_in[s].order    = order;
    assign queue_in[s].id       = push_id[s];
    assign queue_in[s].cancel   = push_cancel[s];
    assign queue_in[s].deadline = push_deadline[s];

    isz_fifo #(
        .T    (isz_pkg::arm_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(push_valid[s]),
        .s_ready(push_room[s]),
        .s_data (queue_in[s]),
        .m_valid(queue_valid[s]),
        .m_ready(queue_ready[s]),
        .m_data (queue_head[s]),
        .level  ()
    );
  end

  // Hold the wheel input back to let requests gather behind it, never while a request waits
  logic wheel_arm_valid;
  logic wheel_arm_ready;
  logic merge_ready;
  logic hold_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_active <= 1'b0;
    else if (!hold_wheel) hold_active <= 1'b0;
    else if (hold_active || !wheel_arm_valid || wheel_arm_ready) hold_active <= 1'b1;
  end

  isz_timer_wheel_order #(
      .N(SOURCES)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .order       (order),
      .req_valid   (queue_valid),
      .req_ready   (queue_ready),
      .req         (queue_head),
      .arm_valid   (wheel_arm_valid),
      .arm_ready   (merge_ready),
      .arm_id      (wheel_arm_id),
      .arm_cancel  (wheel_arm_cancel),
      .arm_deadline(wheel_arm_deadline)
  );

  assign merge_ready = wheel_arm_ready && !hold_active;
  assign wheel_take  = wheel_arm_valid && merge_ready;

  isz_timer_wheel #(
      .CFG(CFG)
  ) u_wheel (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .now         (now),
      .arm_valid   (wheel_arm_valid && !hold_active),
      .arm_ready   (wheel_arm_ready),
      .arm_id      (wheel_arm_id),
      .arm_cancel  (wheel_arm_cancel),
      .arm_deadline(wheel_arm_deadline),
      .fire_valid  (fire_valid),
      .fire_ready  (fire_ready),
      .fire_id     (fire_id)
  );

endmodule
