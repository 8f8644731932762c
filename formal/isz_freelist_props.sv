// Free list properties

module isz_freelist_props #(
    parameter  int DEPTH            = 16,
    parameter  int IDX_W            = 4,
    localparam int ADDR_W           = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int PREFETCH_DEPTH   = 3,
    localparam int PREFETCH_PTR_W   = 2,
    localparam int PREFETCH_LEVEL_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input logic [           IDX_W-1:0] alloc_idx,
    input logic                        free_valid,
    input logic [           IDX_W-1:0] free_idx,
    input logic [             IDX_W:0] level,
    input logic [          ADDR_W-1:0] head,
    input logic [          ADDR_W-1:0] tail,
    input logic [             IDX_W:0] stored,
    input logic                        write,
    input logic [           IDX_W-1:0] write_idx,
    input logic                        read_returned,
    input logic [           IDX_W-1:0] read_idx,
    input logic [           IDX_W-1:0] prefetch_entries [PREFETCH_DEPTH],
    input logic [  PREFETCH_PTR_W-1:0] prefetch_read_ptr,
    input logic [PREFETCH_LEVEL_W-1:0] prefetch_level
`ifdef FORMAL
    ,
    input logic [           IDX_W-1:0] ram              [         DEPTH]
`endif
);

  localparam int COUNT_W = IDX_W + 2;
  localparam int OFFER_LIMIT = 3;

  typedef logic [COUNT_W-1:0] count_t;

  logic                    alloc;
  logic [       DEPTH-1:0] owned;
  count_t                  owned_count;
  logic [       IDX_W-1:0] storage          [DEPTH];
  count_t                  copies           [DEPTH];
  logic                    stray;
  logic                    held_once;
  logic [             2:0] offer_wait;

  assign alloc = alloc_valid && alloc_ready;

  // Read the list storage itself in a proof, else a copy kept from its write port
`ifdef FORMAL
  assign storage = ram;
`else
  logic [IDX_W-1:0] shadow[DEPTH];

  always_ff @(posedge clk) begin
    if (write) shadow[tail] <= write_idx;
  end

  assign storage = shadow;
`endif

  // Track the indices handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (alloc) owned[ADDR_W'(alloc_idx)] <= 1'b1;
      if (free_valid) owned[ADDR_W'(free_idx)] <= 1'b0;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int i = 0; i < DEPTH; i++) owned_count = owned_count + COUNT_W'(owned[i]);
  end

  // Count the copies of each index in storage, in the read in flight and in the prefetch buffer
  always_comb begin
    int slot;
    int value;
    slot  = 0;
    value = -1;
    for (int i = 0; i < DEPTH; i++) copies[i] = '0;
    stray = 1'b0;
    for (int k = 0; k < DEPTH + 1 + PREFETCH_DEPTH; k++) begin
      if (k < DEPTH) begin
        slot  = int'(head) + k;
        slot  = slot >= DEPTH ? slot - DEPTH : slot;
        value = k < int'(stored) ? int'(storage[slot]) : -1;
      end else if (k == DEPTH) begin
        value = read_returned ? int'(read_idx) : -1;
      end else begin
        slot  = int'(prefetch_read_ptr) + k - DEPTH - 1;
        slot  = slot >= PREFETCH_DEPTH ? slot - PREFETCH_DEPTH : slot;
        value = k - DEPTH - 1 < int'(prefetch_level) ? int'(prefetch_entries[slot]) : -1;
      end
      if (value >= DEPTH) stray = 1'b1;
      else if (value >= 0) copies[value] = copies[value] + 1'b1;
    end
  end

  // Every index is handed out, or held exactly once, or not yet swept in
  always_comb begin
    held_once = !stray;
    for (int i = 0; i < DEPTH; i++) begin
      if (copies[i] + COUNT_W'(owned[i]) != COUNT_W'(init_done || i < int'(tail))) held_once = 1'b0;
    end
  end

  // Count cycles with an index free and none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_wait <= '0;
    else if (init_done && level != '0 && !alloc_valid) offer_wait <= offer_wait + 1'b1;
    else offer_wait <= '0;
  end

  // No index handed out twice
  a_alloc_unique :
  assert property (@(posedge clk) !rst_n || !(alloc && owned[ADDR_W'(alloc_idx)]));

  a_alloc_in_range :
  assert property (@(posedge clk) !rst_n || !alloc_valid || 32'(alloc_idx) < DEPTH);

  // None lost
  a_held_once :
  assert property (@(posedge clk) !rst_n || held_once);

  a_level_counts :
  assert property (@(posedge clk) !rst_n || !init_done || 32'(level) + 32'(owned_count) == DEPTH);

  // A free index is offered within OFFER_LIMIT cycles
  a_offer_within :
  assert property (@(posedge clk) !rst_n || offer_wait < 3'(OFFER_LIMIT));

  // Storage lemmas for the induction step
  a_ring :
  assert property (@(posedge clk) !rst_n || (32'(head) < DEPTH && 32'(tail) < DEPTH &&
      32'(stored) <= DEPTH && 32'(level) == 32'(stored) + 32'(read_returned) + 32'(prefetch_level)));

  a_ring_tail :
  assert property (@(posedge clk) !rst_n ||
      32'(tail) == (32'(head) + 32'(stored) >= DEPTH ? 32'(head) + 32'(stored) - DEPTH :
      32'(head) + 32'(stored)));

  a_nothing_out_before_init :
  assert property (@(posedge clk) !rst_n || init_done || owned == '0);

  // Free only what was handed out, after the sweep
  m_free_owned :
  assume property (@(posedge clk) !rst_n || !free_valid ||
      (init_done && 32'(free_idx) < DEPTH && owned[ADDR_W'(free_idx)]));

  // Start in reset
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);
`endif

endmodule

bind isz_freelist isz_freelist_props #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .alloc_valid      (alloc_valid),
    .alloc_ready      (alloc_ready),
    .alloc_idx        (alloc_idx),
    .free_valid       (free_valid),
    .free_idx         (free_idx),
    .level            (level),
    .head             (head),
    .tail             (tail),
    .stored           (stored),
    .write            (write),
    .write_idx        (write_idx),
    .read_returned    (read_returned),
    .read_idx         (read_idx),
    .prefetch_entries (u_prefetch.entries),
    .prefetch_read_ptr(u_prefetch.read_ptr),
    .prefetch_level   (prefetch_level)
`ifdef FORMAL
    ,
    .ram              (u_ram.g_array.mem)
`endif
);
