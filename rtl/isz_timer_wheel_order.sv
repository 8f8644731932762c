// Timer request merge

module isz_timer_wheel_order #(
    parameter int N = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output isz_pkg::order_t                 order,
    input  logic                    [N-1:0] req_valid,
    output logic                    [N-1:0] req_ready,
    input  isz_pkg::arm_t           [N-1:0] req,
    output logic                            arm_valid,
    input  logic                            arm_ready,
    output isz_pkg::timer_id_t              arm_id,
    output logic                            arm_cancel,
    output isz_pkg::time_t                  arm_deadline
);

  import isz_pkg::*;

  // Count cycles for the order stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order <= '0;
    else order <= order + 1'b1;
  end

  // Pass the oldest head, the lower source on a tie. Every source queue shows a request the
  // cycle after its push, so no older request can still be on its way. Two requests of one
  // timer are decided under successive locks and pushed by their releases, so they never tie.
  logic [N-1:0][N-1:0] ahead;
  logic [N-1:0]        pick;

  always_comb begin
    for (int a = 0; a < N; a++) begin
      for (int b = 0; b < N; b++) begin
        order_t gap;
        gap         = req[a].order - req[b].order;
        ahead[a][b] = gap[ORDER_W-1] || (gap == '0 && a < b);
      end
    end
  end

  always_comb begin
    for (int a = 0; a < N; a++) begin
      pick[a] = req_valid[a];
      for (int b = 0; b < N; b++) begin
        if (b != a && req_valid[b] && !ahead[a][b]) pick[a] = 1'b0;
      end
    end
  end

  always_comb begin
    arm_id       = '0;
    arm_cancel   = 1'b0;
    arm_deadline = '0;
    for (int r = 0; r < N; r++) begin
      if (pick[r]) begin
        arm_id       = req[r].id;
        arm_cancel   = req[r].cancel;
        arm_deadline = req[r].deadline;
      end
    end
  end

  assign arm_valid = |req_valid;
  assign req_ready = arm_ready ? pick : '0;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_one_pick : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_valid |-> $onehot(pick));

  a_arm_held : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_valid && !arm_ready |=> arm_valid && $stable({arm_id, arm_cancel, arm_deadline}));

  // Check that the wheel takes the requests in stamp order. The last take is forgotten once it
  // is half the stamp range old, because its stamp no longer compares after that.
  order_t picked_order;
  order_t taken_order;
  order_t taken_gap;
  order_t taken_age;
  logic   taken_before;

  always_comb begin
    picked_order = '0;
    for (int r = 0; r < N; r++) begin
      if (pick[r]) picked_order = req[r].order;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_before <= 1'b0;
      taken_order  <= '0;
    end else if (arm_valid && arm_ready) begin
      taken_before <= 1'b1;
      taken_order  <= picked_order;
    end else if (taken_age[ORDER_W-1]) begin
      taken_before <= 1'b0;
    end
  end

  assign taken_gap = picked_order - taken_order;
  assign taken_age = order - taken_order;

  a_taken_in_order : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arm_valid && arm_ready && taken_before |-> !taken_gap[ORDER_W-1]);

  // The stamps compare correctly while every waiting request is younger than half their range
  for (genvar r = 0; r < N; r++) begin : g_age
    order_t age;

    assign age = order - req[r].order;

    a_age_bounded : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        req_valid[r] |-> !age[ORDER_W-1]);
  end
`endif

endmodule
