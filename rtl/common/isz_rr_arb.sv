// Round-robin arbiter

module isz_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] gnt,
    input  logic         advance
);

  logic [N-1:0] eligible;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Prefer requesters past the last winner, wrapping to the lowest
  assign masked_req = req & eligible;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req & (~req + 1'b1);
  assign gnt        = masked_req != '0 ? masked_gnt : plain_gnt;

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eligible <= '1;
    else if (advance && gnt != '0) eligible <= ~(gnt | (gnt - 1'b1));
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(gnt));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (gnt & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) req != '0 |-> gnt != '0);

  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) advance |-> gnt != '0);
`endif

endmodule
