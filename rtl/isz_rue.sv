// Rate-update engine

module isz_rue (
    input  logic                    clk,
    input  logic                    rst_n,
    input  isz_rue_pkg::rue_param_t params,
    input  logic                    evt_valid,
    output logic                    evt_ready,
    input  isz_rue_pkg::rue_evt_t   evt,
    output logic                    res_valid,
    output isz_rue_pkg::rue_res_t   res
);

  import isz_rue_pkg::*;

  localparam int WINDOWS = 2;
  localparam int FABRIC = 0;
  localparam int ENDPOINT = 1;
  localparam int INCREASE_SCALE = 2 * CWND_FRAC_W - STEP_FRAC_W;
  localparam int PACE_SCALE = CWND_FRAC_W;
  localparam logic [31:0] RTT_MAX = 32'((1 << RTT_W) - 1);
  localparam logic [ACKED_W-1:0] ACKED_MAX = '1;

  // Wide enough for a window plus the largest increase before clamping
  typedef logic [isz_pkg::CWND_W+4:0] wide_cwnd_t;

  typedef enum logic [1:0] {
    HOLD     = 2'd0,
    INCREASE = 2'd1,
    DECREASE = 2'd2
  } action_e;

  typedef struct packed {
    isz_pkg::conn_t     conn;
    isz_pkg::gen_t      gen;
    isz_pkg::rue_kind_e kind;
    isz_pkg::t1_t       rx_time;
    cc_state_t          state;
  } event_t;

  typedef struct packed {
    isz_pkg::conn_t conn;
    isz_pkg::gen_t  gen;
    logic           retransmit;
    isz_pkg::cwnd_t fabric_cwnd;
    isz_pkg::cwnd_t endpoint_cwnd;
    action_e        fabric_action;
    action_e        endpoint_action;
    logic           below_one;
    logic [23:0]    step;
    isz_pkg::t1_t   last_decrease;
    rtt_t           rtt;
    target_t        fabric_target;
    target_t        endpoint_target;
  } carry_t;

  function automatic isz_pkg::cwnd_t clamp(wide_cwnd_t value, isz_pkg::cwnd_t low,
                                           isz_pkg::cwnd_t high);
    if (value < wide_cwnd_t'(low)) return low;
    if (value > wide_cwnd_t'(high)) return high;
    return isz_pkg::cwnd_t'(value);
  endfunction

  function automatic logic [EXCESS_W-1:0] saturate_excess(logic [31:0] excess);
    return excess[31:EXCESS_W] != '0 ? '1 : excess[EXCESS_W-1:0];
  endfunction

  logic [RUE_LATENCY:1] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ready <= 1'b0;
      valid     <= '0;
    end else begin
      evt_ready <= 1'b1;
      valid     <= {valid[RUE_LATENCY-1:1], evt_valid && evt_ready};
    end
  end

  // Stage 1: round trip, delay references and the increase step
  event_t                event1;
  logic           [31:0] residence1;
  logic           [31:0] round_trip1;
  logic           [31:0] fabric_reference1;
  logic           [32:0] endpoint_excess1;
  logic           [31:0] since_decrease1;
  logic           [23:0] step1;
  isz_pkg::cwnd_t        smaller1;

  always_ff @(posedge clk) begin
    logic [ACKED_W-1:0] acked;
    acked = evt.acked[15:ACKED_W] != '0 ? ACKED_MAX : evt.acked[ACKED_W-1:0];
    event1 <= '{
        conn: evt.conn,
        gen: evt.gen,
        kind: evt.kind,
        rx_time: evt.rx_time,
        state: evt.state
    };
    residence1 <= evt.residence;
    round_trip1 <= evt.rx_time - evt.t1;
    fabric_reference1 <= evt.residence + (32'(evt.state.fabric_target) << TARGET_SHIFT);
    endpoint_excess1 <= {1'b0, evt.residence} - (33'(evt.state.endpoint_target) << TARGET_SHIFT);
    since_decrease1 <= evt.rx_time - evt.state.last_decrease;
    step1 <= params.additive_increase * acked;
    smaller1 <= evt.state.fabric_cwnd < evt.state.endpoint_cwnd ? evt.state.fabric_cwnd :
        evt.state.endpoint_cwnd;
  end

  // Stage 2: delays against targets, RTT sample and the window before the event
  event_t                        event2;
  logic           [ WINDOWS-1:0] below2;
  logic           [EXCESS_W-1:0] excess2       [WINDOWS];
  logic                          may_decrease2;
  rtt_t                          sample2;
  logic signed    [     RTT_W:0] rtt_delta2;
  isz_pkg::cwnd_t                previous2;
  logic           [        23:0] step2;

  always_ff @(posedge clk) begin
    logic fabric_negative;
    logic [31:0] fabric_excess;
    rtt_t sample;
    fabric_negative = 1'((round_trip1 - residence1) >> 31);
    fabric_excess   = round_trip1 - fabric_reference1;
    event2 <= event1;

    // Clamp a negative fabric delay to zero
    if (fabric_negative) begin
      below2[FABRIC]  <= event1.state.fabric_target != '0;
      excess2[FABRIC] <= '0;
    end else begin
      below2[FABRIC]  <= fabric_excess[31];
      excess2[FABRIC] <= saturate_excess(fabric_excess);
    end
    below2[ENDPOINT] <= endpoint_excess1[32];
    excess2[ENDPOINT] <= saturate_excess(endpoint_excess1[31:0]);

    may_decrease2 <= !params.once_per_rtt || since_decrease1 >= 32'(event1.state.rtt);

    // Clamp the RTT sample to [0, 2^20 - 1] ns
    if (round_trip1[31]) sample = '0;
    else if (round_trip1 > RTT_MAX) sample = RTT_MAX[RTT_W-1:0];
    else sample = round_trip1[RTT_W-1:0];
    sample2 <= sample;
    rtt_delta2 <= $signed({1'b0, sample}) - $signed({1'b0, event1.state.rtt});

    previous2 <= clamp(wide_cwnd_t'(smaller1), params.cwnd_min, params.cwnd_max);
    step2 <= step1;
  end

  // Stage 3: choose each window's action, update the RTT and start the increase divide
  carry_t                carry          [RUE_LATENCY:3];
  logic           [31:0] product3       [      WINDOWS];
  wide_cwnd_t            small_increase3[      WINDOWS];
  isz_pkg::cwnd_t        increase9;

  always_ff @(posedge clk) begin
    action_e action[WINDOWS];
    logic retransmit;
    retransmit = event2.kind == isz_pkg::RUE_RETRANSMIT;
    for (int w = 0; w < WINDOWS; w++) begin
      if (retransmit || !below2[w]) action[w] = may_decrease2 ? DECREASE : HOLD;
      else action[w] = event2.kind == isz_pkg::RUE_ACK ? INCREASE : HOLD;
    end

    carry[3].conn <= event2.conn;
    carry[3].gen <= event2.gen;
    carry[3].retransmit <= retransmit;
    carry[3].fabric_cwnd <= event2.state.fabric_cwnd;
    carry[3].endpoint_cwnd <= event2.state.endpoint_cwnd;
    carry[3].fabric_action <= action[FABRIC];
    carry[3].endpoint_action <= action[ENDPOINT];
    carry[3].below_one <= previous2 < CWND_ONE;
    carry[3].step <= step2;
    carry[3].last_decrease <= action[FABRIC] == DECREASE || action[ENDPOINT] == DECREASE ?
        event2.rx_time : event2.state.last_decrease;
    carry[3].fabric_target <= event2.state.fabric_target;
    carry[3].endpoint_target <= event2.state.endpoint_target;

    // Move the RTT estimate an eighth of the way to the sample
    if (retransmit) carry[3].rtt <= event2.state.rtt;
    else if (event2.state.rtt == '0) carry[3].rtt <= sample2;
    else
      carry[3].rtt <= rtt_t'($signed({1'b0, event2.state.rtt}) + (rtt_delta2 >>> RTT_GAIN_SHIFT));

    product3[FABRIC] <= params.fabric_gain * excess2[FABRIC];
    product3[ENDPOINT] <= params.endpoint_gain * excess2[ENDPOINT];
    small_increase3[FABRIC] <= wide_cwnd_t'(event2.state.fabric_cwnd) + wide_cwnd_t'({step2, 4'b0});
    small_increase3[ENDPOINT] <= wide_cwnd_t'(event2.state.endpoint_cwnd) +
        wide_cwnd_t'({step2, 4'b0});
  end

  // Delay the event along the pipe
  always_ff @(posedge clk) begin
    for (int i = 4; i <= RUE_LATENCY; i++) carry[i] <= carry[i-1];
  end

  isz_rue_div #(
      .SCALE(INCREASE_SCALE)
  ) u_increase_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid[2]),
      .numerator  (step2),
      .denominator(previous2),
      .quotient   (increase9)
  );

  // Stage 4: decrease fractions
  fraction_t  fraction4      [WINDOWS];
  wide_cwnd_t small_increase4[WINDOWS];

  always_ff @(posedge clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      logic [23:0] scaled;
      scaled = product3[w][31:GAIN_FRAC_W-FRACTION_W];
      if (carry[3].retransmit || scaled > 24'(params.max_decrease))
        fraction4[w] <= params.max_decrease;
      else fraction4[w] <= scaled[FRACTION_W-1:0];
      small_increase4[w] <= small_increase3[w];
    end
  end

  // Stage 5: window times fraction, in two partial products
  logic       [23:0] high_cut5      [WINDOWS];
  logic       [31:0] low_cut5       [WINDOWS];
  wide_cwnd_t        small_increase5[WINDOWS];

  always_ff @(posedge clk) begin
    isz_pkg::cwnd_t window[WINDOWS];
    window[FABRIC]   = carry[4].fabric_cwnd;
    window[ENDPOINT] = carry[4].endpoint_cwnd;
    for (int w = 0; w < WINDOWS; w++) begin
      high_cut5[w] <= window[w][23:16] * fraction4[w];
      low_cut5[w] <= window[w][15:0] * fraction4[w];
      small_increase5[w] <= small_increase4[w];
    end
  end

  // Stage 6: sum the cut
  isz_pkg::cwnd_t cut6           [WINDOWS];
  wide_cwnd_t     small_increase6[WINDOWS];

  always_ff @(posedge clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      cut6[w] <= high_cut5[w] + 24'(low_cut5[w] >> 16);
      small_increase6[w] <= small_increase5[w];
    end
  end

  // Stage 7: decreased windows
  isz_pkg::cwnd_t decreased      [WINDOWS] [10:7];
  wide_cwnd_t     small_increase7[WINDOWS];

  always_ff @(posedge clk) begin
    isz_pkg::cwnd_t window[WINDOWS];
    window[FABRIC]   = carry[6].fabric_cwnd;
    window[ENDPOINT] = carry[6].endpoint_cwnd;
    for (int w = 0; w < WINDOWS; w++) begin
      decreased[w][7] <= window[w] - cut6[w];
      small_increase7[w] <= small_increase6[w];
      for (int i = 8; i <= 10; i++) decreased[w][i] <= decreased[w][i-1];
    end
  end

  // Stage 8: the smaller window as it will be whenever it ends below one packet
  wide_cwnd_t smallest8;

  always_ff @(posedge clk) begin
    wide_cwnd_t candidate[WINDOWS];
    isz_pkg::cwnd_t window[WINDOWS];
    action_e action[WINDOWS];
    window[FABRIC]   = carry[7].fabric_cwnd;
    window[ENDPOINT] = carry[7].endpoint_cwnd;
    action[FABRIC]   = carry[7].fabric_action;
    action[ENDPOINT] = carry[7].endpoint_action;
    for (int w = 0; w < WINDOWS; w++) begin
      // A window that was at least one packet and grows stays at least one packet.
      if (action[w] == INCREASE)
        candidate[w] = carry[7].below_one ? small_increase7[w] : wide_cwnd_t'(CWND_ONE);
      else if (action[w] == DECREASE) candidate[w] = wide_cwnd_t'(decreased[w][7]);
      else candidate[w] = wide_cwnd_t'(window[w]);
    end
    smallest8 <= candidate[FABRIC] < candidate[ENDPOINT] ? candidate[FABRIC] : candidate[ENDPOINT];
  end

  // Stage 9: clamp, decide pacing and start the pacing divide
  isz_pkg::cwnd_t pace_cwnd9;
  logic           paced      [RUE_LATENCY:9];
  isz_pkg::pace_t pace16;

  always_ff @(posedge clk) begin
    if (smallest8 < wide_cwnd_t'(params.cwnd_min)) begin
      paced[9]   <= params.cwnd_min < CWND_ONE;
      pace_cwnd9 <= params.cwnd_min;
    end else begin
      paced[9] <= smallest8 < wide_cwnd_t'(CWND_ONE);
      pace_cwnd9 <= smallest8 > wide_cwnd_t'(params.cwnd_max) ? params.cwnd_max :
          isz_pkg::cwnd_t'(smallest8);
    end
    for (int i = 10; i <= RUE_LATENCY; i++) paced[i] <= paced[i-1];
  end

  isz_rue_div #(
      .SCALE(PACE_SCALE)
  ) u_pace_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid[9]),
      .numerator  (24'(carry[9].rtt)),
      .denominator(pace_cwnd9),
      .quotient   (pace16)
  );

  // Stage 10: increased windows
  wide_cwnd_t increased10[WINDOWS];

  always_ff @(posedge clk) begin
    wide_cwnd_t increase;
    increase = carry[9].below_one ? wide_cwnd_t'({carry[9].step, 4'b0}) : wide_cwnd_t'(increase9);
    increased10[FABRIC]   <= wide_cwnd_t'(carry[9].fabric_cwnd) + increase;
    increased10[ENDPOINT] <= wide_cwnd_t'(carry[9].endpoint_cwnd) + increase;
  end

  // Stage 11: new windows, clamped
  isz_pkg::cwnd_t window11[WINDOWS];

  always_ff @(posedge clk) begin
    isz_pkg::cwnd_t window[WINDOWS];
    action_e action[WINDOWS];
    window[FABRIC]   = carry[10].fabric_cwnd;
    window[ENDPOINT] = carry[10].endpoint_cwnd;
    action[FABRIC]   = carry[10].fabric_action;
    action[ENDPOINT] = carry[10].endpoint_action;
    for (int w = 0; w < WINDOWS; w++) begin
      wide_cwnd_t next;
      if (action[w] == INCREASE) next = increased10[w];
      else if (action[w] == DECREASE) next = wide_cwnd_t'(decreased[w][10]);
      else next = wide_cwnd_t'(window[w]);
      window11[w] <= clamp(next, params.cwnd_min, params.cwnd_max);
    end
  end

  // Stage 12: congestion window, then wait for the pacing divide
  isz_pkg::cwnd_t fabric_cwnd  [RUE_LATENCY:12];
  isz_pkg::cwnd_t endpoint_cwnd[RUE_LATENCY:12];
  isz_pkg::cwnd_t cwnd         [RUE_LATENCY:12];

  always_ff @(posedge clk) begin
    fabric_cwnd[12] <= window11[FABRIC];
    endpoint_cwnd[12] <= window11[ENDPOINT];
    cwnd[12] <= window11[FABRIC] < window11[ENDPOINT] ? window11[FABRIC] : window11[ENDPOINT];
    for (int i = 13; i <= RUE_LATENCY; i++) begin
      fabric_cwnd[i] <= fabric_cwnd[i-1];
      endpoint_cwnd[i] <= endpoint_cwnd[i-1];
      cwnd[i] <= cwnd[i-1];
    end
  end

  // Result
  assign res_valid = valid[RUE_LATENCY];

  always_comb begin
    res.conn                  = carry[RUE_LATENCY].conn;
    res.gen                   = carry[RUE_LATENCY].gen;
    res.state.fabric_cwnd     = fabric_cwnd[RUE_LATENCY];
    res.state.endpoint_cwnd   = endpoint_cwnd[RUE_LATENCY];
    res.state.last_decrease   = carry[RUE_LATENCY].last_decrease;
    res.state.rtt             = carry[RUE_LATENCY].rtt;
    res.state.fabric_target   = carry[RUE_LATENCY].fabric_target;
    res.state.endpoint_target = carry[RUE_LATENCY].endpoint_target;
    res.cwnd                  = cwnd[RUE_LATENCY];
    res.paced                 = paced[RUE_LATENCY];
    res.pace                  = paced[RUE_LATENCY] ? pace16 : '0;
  end

  // Reserved parameter bits
  logic unused_reserved;

  assign unused_reserved = ^{params.reserved0, params.reserved1, params.reserved4};

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  initial begin
    assert ($bits(cc_state_t) == isz_pkg::CC_STATE_W)
    else $error("cc_state_t is %0d bits", $bits(cc_state_t));
    assert (9 + DIV_LATENCY == RUE_LATENCY)
    else $error("pacing divide does not end at the last stage");
  end

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(rst_n) |-> evt_ready);

  a_window_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_valid &&
      params.cwnd_min <= params.cwnd_max |->
      res.state.fabric_cwnd >= params.cwnd_min && res.state.fabric_cwnd <= params.cwnd_max &&
      res.state.endpoint_cwnd >= params.cwnd_min && res.state.endpoint_cwnd <= params.cwnd_max);

  a_paced_below_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_valid &&
      params.cwnd_max >= CWND_ONE |-> res.paced == (res.cwnd < CWND_ONE));
`endif

endmodule
