// Skid buffer

module isz_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic s_valid,
    output logic s_ready,
    input  T     s_data,
    output logic m_valid,
    input  logic m_ready,
    output T     m_data
);

  logic spare_valid;
  logic spare_valid_next;
  T     spare_data;
  logic push;
  logic load;

  assign push = s_valid && s_ready;
  assign load = !m_valid || m_ready;

  // Fill the spare only when the output stalls
  always_comb begin
    spare_valid_next = spare_valid;
    if (load) spare_valid_next = 1'b0;
    else if (push) spare_valid_next = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid     <= 1'b0;
      spare_valid <= 1'b0;
      s_ready     <= 1'b0;
    end else begin
      if (load) m_valid <= spare_valid || push;
      spare_valid <= spare_valid_next;
      s_ready     <= !spare_valid_next;
    end
  end

  // Move data forward
  always_ff @(posedge clk) begin
    if (load) begin
      if (spare_valid) m_data <= spare_data;
      else if (push) m_data <= s_data;
    end
    if (push && !load) spare_data <= s_data;
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_spare_blocks_input :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) spare_valid |-> !s_ready);

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
`endif

endmodule
