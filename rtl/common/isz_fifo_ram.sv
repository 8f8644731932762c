// RAM FIFO

module isz_fifo_ram #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 16,
    parameter int MACRO_MIN_BITS = 4096,
    localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               s_valid,
    output logic               s_ready,
    input  T                   s_data,
    output logic               m_valid,
    input  logic               m_ready,
    output T                   m_data,
    output logic [LEVEL_W-1:0] level
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(DEPTH);

  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] read_ptr_next;
  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level_next;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Update occupancy
  always_comb begin
    level_next = level;
    if (push && !pop) level_next = level + 1'b1;
    if (pop && !push) level_next = level - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level   <= '0;
      s_ready <= 1'b0;
      m_valid <= 1'b0;
    end else begin
      level   <= level_next;
      s_ready <= level_next != FULL;
      m_valid <= level_next != '0;
    end
  end

  // Advance pointers
  assign read_ptr_next = !pop ? read_ptr : read_ptr == LAST ? '0 : read_ptr + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) write_ptr <= write_ptr == LAST ? '0 : write_ptr + 1'b1;
      read_ptr <= read_ptr_next;
    end
  end

  // Read the next head every cycle
  T ram_rdata;

  isz_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         ($bits(T)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_ptr_next),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(write_ptr),
      .wdata(s_data)
  );

  // Pass an entry written as it becomes the head, because the RAM returns the old word
  logic bypass;
  T     bypass_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass <= 1'b0;
    else bypass <= push && write_ptr == read_ptr_next;
  end

  always_ff @(posedge clk) begin
    if (push) bypass_data <= s_data;
  end

  assign m_data = bypass ? bypass_data : ram_rdata;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_ready |-> level != FULL);

  a_valid_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_valid == (level != '0));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> level != FULL);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> level != '0);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
`endif

endmodule
