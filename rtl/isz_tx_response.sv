// Pool response buffer

module isz_tx_response #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 2,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic issue,
    output logic credit,
    input  logic s_valid,
    input  T     s_data,
    output logic m_valid,
    input  logic m_ready,
    output T     m_data
);

  logic               stored_valid;
  T                   stored_data;
  logic [LEVEL_W-1:0] level;
  logic               push;
  logic               push_ready;
  logic [        1:0] in_flight;

  // Hand a response straight through when nothing is stored
  assign m_valid = stored_valid || s_valid;
  assign m_data  = stored_valid ? stored_data : s_data;
  assign push    = s_valid && (stored_valid || !m_ready);

  isz_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data (s_data),
      .m_valid(stored_valid),
      .m_ready(stored_valid && m_ready),
      .m_data (stored_data),
      .level  (level)
  );

  // Count reads accepted in the last two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= {in_flight[0], issue};
  end

  assign credit = 32'(level) + 32'(in_flight[0]) + 32'(in_flight[1]) < DEPTH;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_response_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> push_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_valid |-> in_flight[1]);

  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue |-> credit);
`endif

endmodule
