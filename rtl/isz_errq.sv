// Error queue

module isz_errq #(
    parameter  int NUM_SRC = 4,
    parameter  int DEPTH = 64,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                 [    NUM_SRC-1:0] in_valid,
    input  isz_pkg::errq_entry_t [    NUM_SRC-1:0] in_entry,
    input  logic                                   pop,
    input  logic                                   clear_overflow,
    output logic                                   head_valid,
    output isz_pkg::errq_entry_t                   head,
    output logic                 [    LEVEL_W-1:0] level,
    output logic                                   overflow
);

  import isz_pkg::*;

  // Every source can write in the same cycle, so the queue is split into one bank per source
  localparam int BANKS = 2 ** $clog2(NUM_SRC);
  localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(NUM_SRC + 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(DEPTH);

  if (DEPTH != 2 ** PTR_W || DEPTH < 2 * BANKS) begin : g_depth_check
    $error("isz_errq: DEPTH must be a power of two and at least two rows of banks");
  end

  // Register the sources
  logic        [NUM_SRC-1:0] arrive;
  errq_entry_t [NUM_SRC-1:0] arrive_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arrive <= '0;
    else arrive <= in_valid;
  end

  always_ff @(posedge clk) begin
    arrive_entry <= in_entry;
  end

  // Rank the arrivals in source order
  logic [NUM_SRC-1:0][COUNT_W-1:0] rank;
  logic [COUNT_W-1:0]              arrive_count;

  always_comb begin
    arrive_count = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      rank[s] = arrive_count;
      if (arrive[s]) arrive_count = arrive_count + 1'b1;
    end
  end

  // Take as many as there are free slots, counting a pop of the same cycle
  logic               take_pop;
  logic [LEVEL_W-1:0] free;
  logic [LEVEL_W-1:0] space;
  logic [LEVEL_W-1:0] level_next;
  logic [NUM_SRC-1:0] accept;
  logic [NUM_SRC-1:0] dropped;
  logic [COUNT_W-1:0] accept_count;

  assign take_pop = pop && head_valid;
  assign space    = free + LEVEL_W'(take_pop);

  always_comb begin
    accept_count = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      accept[s]  = arrive[s] && LEVEL_W'(rank[s]) < space;
      dropped[s] = arrive[s] && !accept[s];
      if (accept[s]) accept_count = accept_count + 1'b1;
    end
  end

  // Steer each accepted entry to the bank of its slot
  logic        [PTR_W-1:0] write_ptr;
  logic        [PTR_W-1:0] read_ptr;
  logic        [PTR_W-1:0] read_ptr_next;
  logic        [BANKS-1:0] bank_we;
  logic        [BANKS-1:0][ROW_W-1:0] bank_waddr;
  errq_entry_t [BANKS-1:0] bank_wdata;
  logic        [PTR_W-1:0] slot;

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      slot = write_ptr + PTR_W'(rank[s]);
      if (accept[s]) begin
        bank_we[BANK_W'(slot)]    = 1'b1;
        bank_waddr[BANK_W'(slot)] = ROW_W'(slot >> BANK_W);
        bank_wdata[BANK_W'(slot)] = arrive_entry[s];
      end
    end
  end

  // Advance pointers and occupancy
  assign level_next = level + LEVEL_W'(accept_count) - LEVEL_W'(take_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      level      <= '0;
      free       <= FULL;
      head_valid <= 1'b0;
    end else begin
      write_ptr  <= write_ptr + PTR_W'(accept_count);
      read_ptr   <= read_ptr_next;
      level      <= level_next;
      free       <= FULL - level_next;
      head_valid <= level_next != '0;
    end
  end

  assign read_ptr_next = read_ptr + PTR_W'(take_pop);

  // Read the next head from every bank each cycle
  errq_entry_t [BANKS-1:0] bank_rdata;
  logic        [BANK_W-1:0] head_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    isz_ram_1r1w #(
        .DEPTH         (ROWS),
        .WIDTH         ($bits(errq_entry_t)),
        .MACRO_MIN_BITS(1024)
    ) u_ram (
        .clk  (clk),
        .re   (1'b1),
        .raddr(ROW_W'(read_ptr_next >> BANK_W)),
        .rdata(bank_rdata[b]),
        .we   (bank_we[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_bank <= '0;
    else head_bank <= BANK_W'(read_ptr_next);
  end

  // Pass an entry written as it becomes the head, because the RAM returns the old word
  logic        bypass;
  errq_entry_t bypass_data;
  logic        bypass_hit;
  errq_entry_t bypass_next;

  always_comb begin
    bypass_hit  = 1'b0;
    bypass_next = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (accept[s] && write_ptr + PTR_W'(rank[s]) == read_ptr_next) begin
        bypass_hit  = 1'b1;
        bypass_next = arrive_entry[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass <= 1'b0;
    else bypass <= bypass_hit;
  end

  always_ff @(posedge clk) begin
    if (bypass_hit) bypass_data <= bypass_next;
  end

  assign head = bypass ? bypass_data : bank_rdata[head_bank];

  // Flag an entry that finds the queue full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else if (|dropped) begin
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

  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      level <= FULL);
  a_head_matches_level : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid == (level != '0));
  a_pointers_match_level : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      LEVEL_W'(PTR_W'(write_ptr - read_ptr)) == (level == FULL ? '0 : level));
  a_free_matches_level : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free == FULL - level);
  a_drop_only_when_full : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      |dropped |-> level_next == FULL);
  a_banks_distinct : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $countones(bank_we) == int'(accept_count));
  a_head_held : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid && !pop |=> head_valid && $stable(head));
`endif

endmodule
