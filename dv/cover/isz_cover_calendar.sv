// Calendar cover points

module isz_cover_calendar (
    input logic clk,
    input logic rst_n,
    input logic insert_far
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  cover_calendar_horizon : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    insert_far);

endmodule
