// Rate-update engine definitions

package isz_rue_pkg;

  // Fixed-point formats
  localparam int CWND_FRAC_W = 16;
  localparam int RTT_W = 20;
  localparam int TARGET_W = 14;
  localparam int TARGET_SHIFT = 3;
  localparam int GAIN_FRAC_W = 24;
  localparam int STEP_FRAC_W = 12;
  localparam int FRACTION_W = 16;
  localparam int EXCESS_W = 16;
  localparam int ACKED_W = 8;
  localparam int RTT_GAIN_SHIFT = 3;

  localparam isz_pkg::cwnd_t CWND_ONE = isz_pkg::cwnd_t'(1) << CWND_FRAC_W;

  // Pipeline depths
  localparam int DIV_LATENCY = 7;
  localparam int RUE_LATENCY = 16;

  typedef logic [RTT_W-1:0] rtt_t;
  typedef logic [TARGET_W-1:0] target_t;
  typedef logic [FRACTION_W-1:0] fraction_t;

  typedef struct packed {
    isz_pkg::cwnd_t fabric_cwnd;
    isz_pkg::cwnd_t endpoint_cwnd;
    isz_pkg::t1_t   last_decrease;
    rtt_t           rtt;
    target_t        fabric_target;
    target_t        endpoint_target;
  } cc_state_t;

  // Five register words, word 0 in the low bits
  typedef struct packed {
    logic [30:0]    reserved4;
    logic           once_per_rtt;
    logic [15:0]    endpoint_gain;
    logic [15:0]    fabric_gain;
    fraction_t      max_decrease;
    logic [15:0]    additive_increase;
    logic [7:0]     reserved1;
    isz_pkg::cwnd_t cwnd_max;
    logic [7:0]     reserved0;
    isz_pkg::cwnd_t cwnd_min;
  } rue_param_t;

  localparam rue_param_t RUE_PARAM_DEFAULT = '{
      reserved4: '0,
      once_per_rtt: 1'b1,
      endpoint_gain: 16'd1342,
      fabric_gain: 16'd671,
      max_decrease: 16'd32768,
      additive_increase: 16'd4096,
      reserved1: '0,
      cwnd_max: 24'd8388608,
      reserved0: '0,
      cwnd_min: 24'd1024
  };

  typedef struct packed {
    isz_pkg::conn_t     conn;
    isz_pkg::gen_t      gen;
    isz_pkg::rue_kind_e kind;
    logic [15:0]        acked;
    isz_pkg::t1_t       t1;
    isz_pkg::t1_t       rx_time;
    logic [31:0]        residence;
    cc_state_t          state;
  } rue_evt_t;

  typedef struct packed {
    isz_pkg::conn_t conn;
    isz_pkg::gen_t  gen;
    cc_state_t      state;
    isz_pkg::cwnd_t cwnd;
    isz_pkg::pace_t pace;
    logic           paced;
  } rue_res_t;

  // State of a new connection
  function automatic cc_state_t cc_setup(isz_pkg::cwnd_t cwnd, target_t fabric_target,
                                         target_t endpoint_target);
    cc_state_t state;
    state = '0;
    state.fabric_cwnd = cwnd;
    state.endpoint_cwnd = cwnd;
    state.fabric_target = fabric_target;
    state.endpoint_target = endpoint_target;
    return state;
  endfunction

  // New delay targets, windows and history kept
  function automatic cc_state_t cc_retarget(cc_state_t state, target_t fabric_target,
                                            target_t endpoint_target);
    cc_state_t updated;
    updated = state;
    updated.fabric_target = fabric_target;
    updated.endpoint_target = endpoint_target;
    return updated;
  endfunction

  // Rate port view of the context. The port checks the generation and state in the control
  // segment before it writes a result into the congestion segment.
  typedef struct packed {
    isz_pkg::ctx_cc_t  cc;
    isz_pkg::ctx_ctl_t ctl;
  } rate_view_t;

  // Take the view from a whole context, of which only two segments of ctx are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic rate_view_t rate_view(isz_pkg::ctx_t ctx);
    // verilator lint_on UNUSEDSIGNAL
    rate_view_t view;
    view.cc  = ctx.cc;
    view.ctl = ctx.ctl;
    return view;
  endfunction

  // Place the view in a whole context, other segments zero
  function automatic isz_pkg::ctx_t rate_ctx(rate_view_t view);
    isz_pkg::ctx_t ctx;
    ctx     = '0;
    ctx.cc  = view.cc;
    ctx.ctl = view.ctl;
    return ctx;
  endfunction

endpackage
