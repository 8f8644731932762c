// Timer wheel testbench top

module tb_timer_wheel #(
    parameter int CONNS = 2048,
    parameter int L0_SLOTS = 512,
    parameter int L1_SLOTS = 256
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               time_rst_n,
    input  isz_pkg::time_t     time_start,
    output isz_pkg::time_t     now,
    output logic               init_done,
    input  logic               arm_valid,
    output logic               arm_ready,
    input  isz_pkg::timer_id_t arm_id,
    input  logic               arm_cancel,
    input  isz_pkg::time_t     arm_deadline,
    output logic               fire_valid,
    input  logic               fire_ready,
    output isz_pkg::timer_id_t fire_id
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
  always_ff @(posedge clk or negedge time_rst_n) begin
    if (!time_rst_n) half_ns <= '0;
    else half_ns <= half_ns + 64'd5;
  end

  assign now = time_start + (half_ns >> 1);

  isz_timer_wheel #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .now         (now),
      .arm_valid   (arm_valid),
      .arm_ready   (arm_ready),
      .arm_id      (arm_id),
      .arm_cancel  (arm_cancel),
      .arm_deadline(arm_deadline),
      .fire_valid  (fire_valid),
      .fire_ready  (fire_ready),
      .fire_id     (fire_id)
  );

endmodule
