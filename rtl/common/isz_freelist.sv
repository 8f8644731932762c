// Free list

module isz_freelist #(
    parameter int DEPTH = 16,
    parameter int IDX_W = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             init_done,
    output logic             alloc_valid,
    input  logic             alloc_ready,
    output logic [IDX_W-1:0] alloc_idx,
    input  logic             free_valid,
    input  logic [IDX_W-1:0] free_idx,
    output logic [  IDX_W:0] level
);

  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_LEVEL_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [          ADDR_W-1:0] head;
  logic [          ADDR_W-1:0] tail;
  logic [             IDX_W:0] stored;
  logic                        write;
  logic [           IDX_W-1:0] write_idx;
  logic                        read;
  logic                        read_returned;
  logic [           IDX_W-1:0] read_idx;
  logic                        prefetch_ready;
  logic                        prefetch_valid;
  logic [PREFETCH_LEVEL_W-1:0] prefetch_level;
  logic [PREFETCH_LEVEL_W-1:0] prefetch_claimed;
  logic                        alloc;

  if (2 ** IDX_W < DEPTH) begin : g_index_check
    $error("IDX_W is too narrow for DEPTH");
  end

  // Sweep every index in once after reset, then take frees
  assign write            = !init_done || free_valid;
  assign write_idx        = init_done ? free_idx : IDX_W'(tail);

  // Read ahead while the prefetch buffer has an unclaimed slot
  assign prefetch_claimed = prefetch_level + PREFETCH_LEVEL_W'(read_returned);
  assign read             = stored != '0 && prefetch_claimed < PREFETCH_LEVEL_W'(PREFETCH_DEPTH);

  assign alloc_valid      = init_done && prefetch_valid;
  assign alloc            = alloc_valid && alloc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done     <= 1'b0;
      head          <= '0;
      tail          <= '0;
      stored        <= '0;
      level         <= '0;
      read_returned <= 1'b0;
    end else begin
      if (!init_done && tail == LAST) init_done <= 1'b1;
      if (write) tail <= tail == LAST ? '0 : tail + 1'b1;
      if (read) head <= head == LAST ? '0 : head + 1'b1;
      stored        <= stored + (IDX_W + 1)'(write) - (IDX_W + 1)'(read);
      level         <= level + (IDX_W + 1)'(write) - (IDX_W + 1)'(alloc);
      read_returned <= read;
    end
  end

  isz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(IDX_W)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(head),
      .rdata(read_idx),
      .we   (write),
      .waddr(tail),
      .wdata(write_idx)
  );

  isz_fifo #(
      .T    (logic [IDX_W-1:0]),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_returned),
      .s_ready(prefetch_ready),
      .s_data (read_idx),
      .m_valid(prefetch_valid),
      .m_ready(alloc),
      .m_data (alloc_idx),
      .level  (prefetch_level)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_free_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_valid |-> init_done);

  a_no_free_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free_valid |-> level < (IDX_W + 1)'(DEPTH));

  a_free_idx_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free_valid |-> 32'(free_idx) < DEPTH);

  a_prefetch_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_returned |-> prefetch_ready);

  a_level_matches_storage :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      level == stored + (IDX_W + 1)'(read_returned) + (IDX_W + 1)'(prefetch_level));
`endif

endmodule
