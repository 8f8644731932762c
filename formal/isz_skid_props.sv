// Skid buffer properties

module isz_skid_props #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             spare_valid,
    input logic [WIDTH-1:0] spare_data
);

  localparam int CAPACITY = 2;
  localparam int COUNT_W = 3;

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
  logic [WIDTH-1:0]   watch_data;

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

  // Nothing lost or duplicated
  a_count_held :
  assert property (@(posedge clk) !rst_n || (held <= COUNT_W'(CAPACITY) &&
      held == COUNT_W'(m_valid) + COUNT_W'(spare_valid)));

  a_followed_held :
  assert property (@(posedge clk) !rst_n || !watch_armed || watch_distance < held);

  // Order kept
  a_order :
  assert property (@(posedge clk) !rst_n || !watch_leaves || m_data == watch_data);

  // Output offered and input taken without delay
  a_valid_when_held :
  assert property (@(posedge clk) !rst_n || m_valid == (held != '0));

  a_ready_when_room :
  assert property (@(posedge clk) !rst_n || !settled || s_ready == (held < COUNT_W'(CAPACITY)));

  // Storage lemma for the induction step
  a_followed_stored :
  assert property (@(posedge clk) !rst_n || !watch_armed ||
      (watch_distance == '0 ? m_data : spare_data) == watch_data);

  // Start in reset
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);
`endif

endmodule

bind isz_skid isz_skid_props #(
    .WIDTH($bits(T))
) u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .spare_valid(spare_valid),
    .spare_data (spare_data)
);
