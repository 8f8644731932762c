// Cache line replacement order

module isz_ctx_lru #(
    parameter  int LINES  = 16,
    localparam int LINE_W = $clog2(LINES)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              touch_valid,
    input  logic [LINE_W-1:0] touch_line,
    input  logic [ LINES-1:0] candidate,
    output logic [ LINES-1:0] victim
);

  // Set newer[i][j] when line i was used after line j
  logic [LINES-1:0][LINES-1:0] newer;

  // Pick the candidate that every other candidate is newer than
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      victim[i] = candidate[i];
      for (int j = 0; j < LINES; j++) begin
        if (j != i && candidate[j] && !newer[j][i]) victim[i] = 1'b0;
      end
    end
  end

  // Move the touched line to the newest place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LINES; i++) begin
        for (int j = 0; j < LINES; j++) newer[i][j] <= i > j;
      end
    end else if (touch_valid) begin
      for (int j = 0; j < LINES; j++) begin
        if (LINE_W'(j) != touch_line) begin
          newer[touch_line][j] <= 1'b1;
          newer[j][touch_line] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_victim_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(victim));

  a_victim_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) candidate != '0 |-> victim != '0);
`endif

endmodule
