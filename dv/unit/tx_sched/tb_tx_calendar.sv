// Calendar testbench top

module tb_tx_calendar #(
    parameter int CONNS = 256
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           init_done,
    output logic           cal_init_done,
    input  isz_pkg::time_t now,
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
      wheel_l0_slots: isz_pkg::CFG_DEFAULT.wheel_l0_slots,
      wheel_l1_slots: isz_pkg::CFG_DEFAULT.wheel_l1_slots,
      wheel_slot_ns: isz_pkg::CFG_DEFAULT.wheel_slot_ns
  };

  isz_tx_calendar #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cal_init_done(cal_init_done),
      .now          (now),
      .insert_valid (insert_valid),
      .insert_ready (insert_ready),
      .insert_conn  (insert_conn),
      .insert_due   (insert_due),
      .insert_gen   (insert_gen),
      .lift_valid   (lift_valid),
      .lift_conn    (lift_conn),
      .lift_gen     (lift_gen),
      .ready_valid  (ready_valid),
      .ready_conn   (ready_conn),
      .far_tick     (far_tick)
  );

endmodule
