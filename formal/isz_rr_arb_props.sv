// Round-robin arbiter properties

module isz_rr_arb_props #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt,
    input logic         advance,
    input logic [N-1:0] eligible
);

  localparam int COUNT_W = $clog2(N + 1) + 1;

  typedef logic [COUNT_W-1:0] count_t;

  count_t waits [N];
  count_t pointer;
  logic   waits_bounded;
  logic   waits_behind_pointer;
  logic   eligible_upper;

  // Count the grants taken by others while each request stays up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) waits[i] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && gnt[i])) waits[i] <= '0;
        else if (advance && gnt != '0) waits[i] <= waits[i] + 1'b1;
      end
    end
  end

  // Find the pointer, the lowest eligible position, which wraps to 0 when none is
  always_comb begin
    pointer = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (eligible[i]) pointer = COUNT_W'(i);
    end
  end

  // Relate each wait to the requester's distance past the pointer
  always_comb begin
    waits_bounded        = 1'b1;
    waits_behind_pointer = 1'b1;
    for (int i = 0; i < N; i++) begin
      int distance;
      distance = i >= int'(pointer) ? i - int'(pointer) : i + N - int'(pointer);
      if (int'(waits[i]) > N - 1) waits_bounded = 1'b0;
      if (req[i] && int'(waits[i]) + distance > N - 1) waits_behind_pointer = 1'b0;
    end
  end

  assign eligible_upper = ((~eligible) & (~eligible + 1'b1)) == '0;

  // Exclusive grant
  a_grant_one_hot :
  assert property (@(posedge clk) !rst_n || (gnt & (gnt - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || (gnt & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) !rst_n || req == '0 || gnt != '0);

  // A held request waits for at most N - 1 grants to others
  a_wait_bounded :
  assert property (@(posedge clk) !rst_n || waits_bounded);

  // Pointer lemmas for the induction step
  a_eligible_upper :
  assert property (@(posedge clk) !rst_n || eligible_upper);

  a_waits_behind_pointer :
  assert property (@(posedge clk) !rst_n || waits_behind_pointer);

  // Advance only with a grant
  m_advance_granted :
  assume property (@(posedge clk) !rst_n || !advance || gnt != '0);

  // Start in reset
`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);
`endif

endmodule

bind isz_rr_arb isz_rr_arb_props #(
    .N(N)
) u_props (
    .clk     (clk),
    .rst_n   (rst_n),
    .req     (req),
    .gnt     (gnt),
    .advance (advance),
    .eligible(eligible)
);
