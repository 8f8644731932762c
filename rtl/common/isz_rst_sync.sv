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

  assign rst_n_out = chain[STAGES-1];

`ifndef SYNTHESIS
  a_assert_follows_input :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  a_release_after_input :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, STAGES));
`endif

endmodule
