// Context cache cover points

module isz_cover_slice (
    input logic clk,
    input logic rst_n,
    input logic admit_waiting,
    input logic admit_taken,
    input logic line_free,
    input logic writeback
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  cover_cache_all_busy : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    admit_waiting && !admit_taken && !line_free);
  cover_victim_writeback : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    writeback);

endmodule
