// Error queue

module isz_errq #(
    parameter int NUM_SRC = 3,
    parameter int DEPTH = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                 [    NUM_SRC-1:0] in_valid,
    input  isz_pkg::errq_entry_t [    NUM_SRC-1:0] in_entry,
    input  logic                                   pop,
    input  logic                                   clear_overflow,
    output logic                                   head_valid,
    output isz_pkg::errq_entry_t                   head,
    output logic                 [$clog2(DEPTH+1)-1:0] level,
    output logic                                   overflow
);

  import isz_pkg::*;

  localparam int STAGE_DEPTH = 2;

  // Stage each source so that entries of one cycle are kept
  logic        [NUM_SRC-1:0] stage_ready;
  logic        [NUM_SRC-1:0] stage_valid;
  errq_entry_t [NUM_SRC-1:0] stage_entry;
  logic        [NUM_SRC-1:0] stage_grant;
  logic                      queue_ready;
  logic                      queue_push;
  errq_entry_t               queue_entry;
  logic        [NUM_SRC-1:0] dropped;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_SRC-1:0][$clog2(STAGE_DEPTH+1)-1:0] stage_level;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_stage
    isz_fifo #(
        .T    (errq_entry_t),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(in_valid[s]),
        .s_ready(stage_ready[s]),
        .s_data (in_entry[s]),
        .m_valid(stage_valid[s]),
        .m_ready(stage_grant[s] && queue_ready),
        .m_data (stage_entry[s]),
        .level  (stage_level[s])
    );

    assign dropped[s] = in_valid[s] && !stage_ready[s];
  end

  isz_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (stage_valid),
      .gnt    (stage_grant),
      .advance(queue_push)
  );

  always_comb begin
    queue_entry = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (stage_grant[s]) queue_entry = stage_entry[s];
    end
  end

  // Drop at the queue instead of blocking the stage when software is slow
  logic queue_space;

  assign queue_push  = |stage_valid;
  assign queue_ready = 1'b1;

  isz_fifo_ram #(
      .T    (errq_entry_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push && queue_space),
      .s_ready(queue_space),
      .s_data (queue_entry),
      .m_valid(head_valid),
      .m_ready(pop && head_valid),
      .m_data (head),
      .level  (level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else if ((queue_push && !queue_space) || (|dropped)) begin
      overflow <= 1'b1;
    end else if (clear_overflow) begin
      overflow <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_grant_onehot : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0(stage_grant));
  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(level) <= DEPTH);
`endif

endmodule
