// Linked list head and tail

module isz_tx_list #(
    parameter type T = isz_pkg::conn_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic valid,
    output T     head,
    input  logic pop,
    input  T     link_rdata,
    input  logic append,
    input  T     append_head,
    input  T     append_tail,
    output logic link_we,
    output T     link_waddr,
    output T     link_wdata
);

  logic valid_q;
  T     head_q;
  T     tail_q;
  logic from_ram;
  logic emptied;
  logic valid_next;
  T     head_next;
  T     tail_next;
  logic from_ram_next;

  // Take the head from the link read after a pop
  assign head    = from_ram ? link_rdata : head_q;
  assign valid   = valid_q;
  assign emptied = pop && head == tail_q;

  always_comb begin
    valid_next    = valid_q;
    head_next     = head;
    tail_next     = tail_q;
    from_ram_next = 1'b0;
    link_we       = 1'b0;
    link_waddr    = tail_q;
    link_wdata    = append_head;

    // Pop the head
    if (pop) begin
      if (emptied) valid_next = 1'b0;
      else from_ram_next = 1'b1;
    end

    // Append one entry or a whole chain
    if (append) begin
      if (!valid_q || emptied) begin
        head_next     = append_head;
        valid_next    = 1'b1;
        from_ram_next = 1'b0;
      end else begin
        link_we = 1'b1;
      end
      tail_next = append_tail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      head_q   <= '0;
      tail_q   <= '0;
      from_ram <= 1'b0;
    end else begin
      valid_q  <= valid_next;
      head_q   <= head_next;
      tail_q   <= tail_next;
      from_ram <= from_ram_next;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> valid_q);

  a_pending_head_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) from_ram |-> valid_q);
`endif

endmodule
