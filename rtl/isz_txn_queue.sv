// Shared output queue

module isz_txn_queue #(
    parameter type T = logic [7:0],
    parameter int WRITERS = 2,
    // Entries of each writer. The array has room for four writers, because Verilator cannot
    // size a parameter array by another parameter.
    parameter int SHARE[4] = '{default: 4},
    parameter int RAM_MIN_BITS = 64,
    parameter int RAM_MIN_DEPTH = 2,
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

  function automatic int share_total();
    int total = 0;
    for (int w = 0; w < WRITERS; w++) total += SHARE[w];
    return total;
  endfunction

  localparam int DEPTH = share_total();
  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic [SOURCE_W-1:0] sources     [  DEPTH];
  logic [   PTR_W-1:0] write_ptr;
  logic [   PTR_W-1:0] read_ptr;
  logic [   PTR_W-1:0] slot        [WRITERS];
  logic [ LEVEL_W-1:0] write_count;
  logic                pop;
  logic [ LEVEL_W-1:0] level;
  logic [SOURCE_W-1:0] head_source;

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
      if (s_valid[w]) sources[slot[w]] <= SOURCE_W'(w);
    end
  end

  // Advance pointers and occupancy
  assign m_valid     = level != '0;
  assign head_source = sources[read_ptr];
  assign pop         = m_valid && m_ready;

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

  // Keep each writer's entries in its own FIFO, in a RAM when the share is large
  logic [WRITERS-1:0] bank_pop;
  T     [WRITERS-1:0] bank_data;

  for (genvar w = 0; w < WRITERS; w++) begin : g_bank
    localparam bit IN_RAM = SHARE[w] >= RAM_MIN_DEPTH && SHARE[w] * $bits(T) > RAM_MIN_BITS;

    assign bank_pop[w] = pop && head_source == SOURCE_W'(w);

    if (IN_RAM) begin : g_ram
      // Round the depth up to a power of two, so the pointers wrap by themselves and the read
      // address is in range from reset on
      localparam int BANK_PTR_W = $clog2(SHARE[w]);

      logic [BANK_PTR_W-1:0] bank_write_ptr;
      logic [BANK_PTR_W-1:0] bank_read_ptr;
      logic [BANK_PTR_W-1:0] bank_read_next;

      assign bank_read_next = bank_read_ptr + BANK_PTR_W'(bank_pop[w]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_write_ptr <= '0;
          bank_read_ptr  <= '0;
        end else begin
          if (s_valid[w]) bank_write_ptr <= bank_write_ptr + 1'b1;
          bank_read_ptr <= bank_read_next;
        end
      end

      isz_ram_1r1w #(
          .DEPTH         (2 ** BANK_PTR_W),
          .WIDTH         ($bits(T)),
          .MACRO_MIN_BITS(RAM_MIN_BITS)
      ) u_ram (
          .clk  (clk),
          .re   (1'b1),
          .raddr(bank_read_next),
          .rdata(bank_data[w]),
          .we   (s_valid[w]),
          .waddr(bank_write_ptr),
          .wdata(s_data[w])
      );
    end else begin : g_flops
      localparam int BANK_LEVEL_W = $clog2(SHARE[w] + 1);

      logic                    unused_ready;
      logic                    unused_valid;
      logic [BANK_LEVEL_W-1:0] unused_level;

      isz_fifo #(
          .T    (T),
          .DEPTH(SHARE[w])
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid[w]),
          .s_ready(unused_ready),
          .s_data (s_data[w]),
          .m_valid(unused_valid),
          .m_ready(bank_pop[w]),
          .m_data (bank_data[w]),
          .level  (unused_level)
      );
    end
  end

  // Pass an entry written as it becomes the head, because a RAM returns the old word then.
  // Only the head of the whole queue can be such an entry.
  logic [PTR_W-1:0] read_next;
  logic             bypass;
  T                 bypass_data;
  logic             bypass_next;
  T                 bypass_next_data;

  assign read_next = pop ? wrap({1'b0, read_ptr} + 1'b1) : read_ptr;

  always_comb begin
    bypass_next      = 1'b0;
    bypass_next_data = s_data[0];
    for (int w = 0; w < WRITERS; w++) begin
      if (s_valid[w] && slot[w] == read_next) begin
        bypass_next      = 1'b1;
        bypass_next_data = s_data[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass <= 1'b0;
    else bypass <= bypass_next;
  end

  always_ff @(posedge clk) begin
    if (bypass_next) bypass_data <= bypass_next_data;
  end

  // Take the head from the writer that wrote it
  always_comb begin
    m_data = bypass_data;
    if (!bypass) begin
      for (int w = 0; w < WRITERS; w++) begin
        if (head_source == SOURCE_W'(w)) m_data = bank_data[w];
      end
    end
  end

  // Report whose entry left
  always_comb begin
    popped = '0;
    if (pop) popped[head_source] = 1'b1;
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_writers_fit :
  assert property (@(posedge clk) WRITERS <= 4);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(level) + 32'(write_count) <= DEPTH);

  // Count each writer's entries
  int held[WRITERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WRITERS; w++) held[w] <= 0;
    end else begin
      for (int w = 0; w < WRITERS; w++) held[w] <= held[w] + int'(s_valid[w]) - int'(bank_pop[w]);
    end
  end

  for (genvar w = 0; w < WRITERS; w++) begin : g_share_checks
    a_writer_within_share :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        held[w] + int'(s_valid[w]) <= SHARE[w]);

    a_pop_present :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_pop[w] |-> held[w] > 0);
  end

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
`endif

endmodule
