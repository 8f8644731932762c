// Timer wheel cover points

module isz_cover_cascade (
    input logic clk,
    input logic rst_n,
    input logic moved
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  cover_wheel_cascade : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    moved);

endmodule
