// FIFO properties

module isz_fifo_props #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level,
    input logic [  WIDTH-1:0] entries  [DEPTH],
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr
);

  localparam int COUNT_W = LEVEL_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  count_t             pushed;
  count_t             popped;
  count_t             held;
  logic               push;
  logic               pop;
  logic               settled;
  logic               watch;
  logic               watch_armed;
  logic               watch_take;
  logic               watch_leaves;
  count_t             watch_count;
  count_t             watch_distance;
  logic [  WIDTH-1:0] watch_data;
  logic [  PTR_W-1:0] watch_slot;
  logic [  PTR_W-1:0] write_slot;

  // Choose entries to follow, any of them in a proof
`ifdef FORMAL
  (* anyseq *) logic watch_choice;
  assign watch = watch_choice;
`else
  always_ff @(posedge clk) watch <= 1'($urandom);
`endif

  assign push           = s_valid && s_ready;
  assign pop            = m_valid && m_ready;
  assign held           = pushed - popped;
  assign watch_distance = watch_count - popped;
  assign watch_take     = push && watch && !watch_armed;
  assign watch_leaves   = pop && watch_armed && watch_distance == '0;

  // Count pushes and pops, and note the place of the followed entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed      <= '0;
      popped      <= '0;
      settled     <= 1'b0;
      watch_armed <= 1'b0;
      watch_count <= '0;
    end else begin
      settled <= 1'b1;
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
      if (watch_leaves) watch_armed <= 1'b0;
      else if (watch_take) watch_armed <= 1'b1;
      if (watch_take) watch_count <= pushed;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_take) watch_data <= s_data;
  end

  // Find the storage slots of the followed entry and of the next push
  always_comb begin
    int slot;
    slot = int'(read_ptr) + int'(watch_distance);
    if (slot >= DEPTH) slot = slot - DEPTH;
    watch_slot = PTR_W'(slot);
    slot = int'(read_ptr) + int'(held);
    if (slot >= DEPTH) slot = slot - DEPTH;
    write_slot = PTR_W'(slot);
  end

  // Nothing lost or duplicated
  a_level_counts :
  assert property (@(posedge clk) !rst_n || (COUNT_W'(level) == held && held <= COUNT_W'(DEPTH)));

  a_followed_held :
  assert property (@(posedge clk) !rst_n || !watch_armed || watch_distance < held);

  // Order kept
  a_order :
  assert property (@(posedge clk) !rst_n || !watch_leaves || m_data == watch_data);

  // Output offered and input taken without delay
  a_valid_when_held :
  assert property (@(posedge clk) !rst_n || m_valid == (held != '0));

  a_ready_when_room :
  assert property (@(posedge clk) !rst_n || !settled || s_ready == (held < COUNT_W'(DEPTH)));

  // Storage lemmas for the induction step
  a_pointers_in_range :
  assert property (@(posedge clk) !rst_n || (32'(read_ptr) < DEPTH && 32'(write_ptr) < DEPTH));

  a_write_slot :
  assert property (@(posedge clk) !rst_n || write_ptr == write_slot);

  a_followed_stored :
  assert property (@(posedge clk) !rst_n || !watch_armed || entries[watch_slot] == watch_data);

  // Start in reset
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);
`endif

endmodule

bind isz_fifo isz_fifo_props #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_ready  (s_ready),
    .s_data   (s_data),
    .m_valid  (m_valid),
    .m_ready  (m_ready),
    .m_data   (m_data),
    .level    (level),
    .entries  (entries),
    .write_ptr(write_ptr),
    .read_ptr (read_ptr)
);
