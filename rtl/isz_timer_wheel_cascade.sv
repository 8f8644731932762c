// Timer wheel cascade walk

module isz_timer_wheel_cascade #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type link_t = logic,
    localparam int L0_W = $clog2(CFG.wheel_l0_slots),
    localparam int L1_W = $clog2(CFG.wheel_l1_slots),
    localparam int BLOCK_SHIFT = L0_W - 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            initializing,
    input  logic [BLOCK_SHIFT-1:BLOCK_SHIFT-2] cursor_quarter,
    input  logic [L1_W-1:0] cursor_block,
    input  logic            start,
    input  logic            issue,
    input  logic            head_issue,
    input  logic            s1_step,
    input  link_t           s1_next,
    input  logic            s2_resolved,
    input  logic            s2_pop,
    input  link_t           s2_result,
    input  logic            arm_waiting,
    output logic            done,
    output logic            need_head,
    output logic [L1_W-1:0] slot,
    output link_t           next,
    output logic            first
);

  // The cascade must keep up with PACE_UP steps in every PACE_DOWN cycles of
  // its block. While it is behind, it goes ahead of arms.
  localparam int PACE_UP = 15;
  localparam int PACE_DOWN = 16;
  localparam int CREDIT_W = 16;

  typedef logic signed [CREDIT_W-1:0] credit_t;

  localparam credit_t CREDIT_MAX = credit_t'(1 << (CREDIT_W - 2));

  link_t   pointer;
  logic    turn;
  credit_t credit;
  logic    step;
  logic    late;
  logic    urgent;

  // Follow the list speculatively, restarting from the true head when a pop misses
  always_comb begin
    next = pointer;
    if (s2_resolved && !s2_pop) next = s2_result;
    else if (s1_step) next = s1_next;
    else if (s2_resolved) next = s2_result;
  end

  // Go first in the last quarter of the block, or when behind the pace
  assign step   = issue && !head_issue;
  assign late   = !done && &cursor_quarter;
  assign urgent = !done && credit > 0;
  assign first  = turn || late || urgent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done      <= 1'b1;
      need_head <= 1'b0;
      slot      <= '0;
      turn      <= 1'b0;
      pointer   <= '0;
      credit    <= '0;
    end else if (initializing) begin
      done <= 1'b1;
    end else begin
      if (start) begin
        slot      <= cursor_block + L1_W'(2);
        done      <= 1'b0;
        need_head <= 1'b1;
        pointer   <= '0;
        credit    <= '0;
      end else if (!done) begin
        if (step) credit <= credit + credit_t'(PACE_UP) - credit_t'(PACE_DOWN);
        else if (credit < CREDIT_MAX) credit <= credit + credit_t'(PACE_UP);
      end

      if (head_issue) need_head <= 1'b0;
      if (s2_resolved || s1_step) pointer <= next;
      if (s2_resolved && !s2_result.valid) done <= 1'b1;
      if (arm_waiting) turn <= !issue;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_start_when_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start |-> done);

  a_step_when_running :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue |-> !done);
`endif

endmodule
