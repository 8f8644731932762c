// Scheduler cover points

module isz_cover_sched (
    input logic clk,
    input logic rst_n,
    input logic pool_wait_append,
    input logic pool_wait_pop
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  cover_pool_wait_used : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pool_wait_append);
  cover_pool_wait_woken : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pool_wait_pop);

endmodule
