// Timer wheel build at 256 connections

module isz_timer_wheel_c256 (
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

  isz_timer_wheel #(
      .CFG(isz_pkg::CFG_C256)
  ) u_timer_wheel (
      .*
  );

endmodule
