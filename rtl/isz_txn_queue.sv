// Shared output queue

module isz_txn_queue #(
    parameter type T = logic [7:0],
    parameter int WRITERS = 2,
    parameter int DEPTH = 8,
    localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int SOURCE_W = WRITERS > 1 ? $clog2(WRITERS) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [WRITERS-1:0] s_valid,
    input  T     [WRITERS-1:0] s_data,
    output logic               m_valid,
    input  logic               m_ready,
    output T                   m_data,
    output logic [WRITERS-1:0] popped
);

  T                    entries     [  DEPTH];
  logic [SOURCE_W-1:0] sources     [  DEPTH];
  logic [   PTR_W-1:0] write_ptr;
  logic [   PTR_W-1:0] read_ptr;
  logic [   PTR_W-1:0] slot        [WRITERS];
  logic [ LEVEL_W-1:0] write_count;
  logic                pop;
  logic [ LEVEL_W-1:0] level;

  function automatic logic [PTR_W-1:0] wrap(logic [PTR_W:0] position);
    if (32'(position) >= DEPTH) return PTR_W'(32'(position) - DEPTH);
    return PTR_W'(position);
  endfunction

  // Place same-cycle writes in writer order
  always_comb begin
    write_count = '0;
    for (int w = 0; w < WRITERS; w++) begin
      slot[w] = wrap({1'b0, write_ptr} + (PTR_W + 1)'(write_count));
      if (s_valid[w]) write_count = write_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (s_valid[w]) begin
        entries[slot[w]] <= s_data[w];
        sources[slot[w]] <= SOURCE_W'(w);
      end
    end
  end

  // Advance pointers and occupancy
  assign m_valid = level != '0;
  assign m_data  = entries[read_ptr];
  assign pop     = m_valid && m_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      write_ptr <= wrap({1'b0, write_ptr} + (PTR_W + 1)'(write_count));
      if (pop) read_ptr <= wrap({1'b0, read_ptr} + 1'b1);
      level <= level + write_count - LEVEL_W'(pop);
    end
  end

  // Report whose entry left
  always_comb begin
    popped = '0;
    if (pop) popped[sources[read_ptr]] = 1'b1;
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(level) + 32'(write_count) <= DEPTH);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
`endif

endmodule
