// Reset synchronizer

module isz_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

  // Gate the output with the raw reset too. A reset held low from power-up has no falling edge,
  // so in simulation the chain keeps its random start value until the first clock edge, and
  // every check downstream would see it.
  assign rst_n_out = chain[STAGES-1] && rst_n_in;

`ifndef SYNTHESIS
  // Check the history only from the first clock edge in reset, because it is random before
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n_in) reset_seen <= 1'b1;

  a_assert_follows_input :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  a_chain_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n_in |=> chain == '0);

  a_release_after_input :
  assert property (@(posedge clk) disable iff (!reset_seen)
      $rose(rst_n_out) |-> $past(rst_n_in, STAGES));
`endif

endmodule
