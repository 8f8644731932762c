// Scheduler membership of one class

module isz_tx_member #(
    parameter  int CONNS     = 2048,
    localparam int ADDR_W    = $clog2(CONNS),
    localparam int TAGS      = isz_tx_pkg::EVENTS,
    localparam int TAG_W     = isz_tx_pkg::EVENT_W,
    localparam int OUT_DEPTH = 4,
    localparam int OUT_W     = $clog2(OUT_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            init_done,
    input  logic                            wake_valid,
    output logic                            wake_ready,
    input  isz_pkg::conn_t                  wake_conn,
    output logic                            claim_ready,
    input  logic                            claim_valid,
    input  isz_pkg::conn_t                  claim_conn,
    output logic                [TAG_W-1:0] claim_tag,
    input  logic                            finish_valid,
    output logic                            finish_ready,
    input  logic                [TAG_W-1:0] finish_tag,
    input  isz_tx_pkg::finish_e             finish_outcome,
    input  isz_pkg::t1_t                    finish_due,
    input  isz_pkg::gen_t                   finish_gen,
    output logic                            op_valid,
    input  logic                            op_ready,
    output isz_pkg::conn_t                  op_conn,
    output isz_tx_pkg::finish_e             op_outcome,
    output isz_pkg::t1_t                    op_due,
    output isz_pkg::gen_t                   op_gen,
    output logic                            op_kick
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  typedef struct packed {
    conn_t   conn;
    finish_e outcome;
    t1_t     due;
    gen_t    gen;
    logic    kick;
  } op_t;

  // A parked connection waits on a pool list. Kicked means that a wake has asked for the pool
  // lists to be moved on past it.
  typedef enum logic [1:0] {
    M_NONE   = 2'd0,
    M_QUEUED = 2'd1,
    M_PARKED = 2'd2,
    M_KICKED = 2'd3
  } member_e;

  // Clear every entry after reset
  logic [ADDR_W:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == (ADDR_W + 1)'(CONNS - 1)) init_done <= 1'b1;
    end
  end

  // A connection in service stays QUEUED in the RAM and holds a tag. A wake
  // that finds it there sets the tag's re-wake flag instead of queueing it.
  logic  [ TAGS-1:0] tag_busy;
  conn_t [ TAGS-1:0] tag_conn;
  logic  [ TAGS-1:0] tag_rewake;
  logic              tag_free_found;
  logic  [TAG_W-1:0] tag_free;

  always_comb begin
    tag_free_found = 1'b0;
    tag_free       = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        tag_free_found = 1'b1;
        tag_free       = TAG_W'(t);
      end
    end
  end

  assign claim_ready = init_done && tag_free_found;
  assign claim_tag   = tag_free;

  // Take finishes ahead of wakes
  logic                s0_take;
  logic                s0_finish;
  conn_t               s0_conn;
  logic                room;
  logic    [OUT_W-1:0] out_level;
  logic                out_ready;

  logic                s1_valid;
  logic                s1_finish;
  conn_t               s1_conn;
  logic    [TAG_W-1:0] s1_tag;
  finish_e             s1_outcome;
  t1_t                 s1_due;
  gen_t                s1_gen;

  assign room         = 32'(out_level) + 32'(s1_valid) < OUT_DEPTH;
  assign finish_ready = init_done && room;
  assign wake_ready   = init_done && room && !finish_valid;
  assign s0_finish    = finish_valid;
  assign s0_take      = finish_ready && (finish_valid || wake_valid);
  assign s0_conn      = finish_valid ? tag_conn[finish_tag] : wake_conn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_finish  <= 1'b0;
      s1_conn    <= '0;
      s1_tag     <= '0;
      s1_outcome <= FIN_DROP;
      s1_due     <= '0;
      s1_gen     <= '0;
    end else begin
      s1_valid <= s0_take;
      if (s0_take) begin
        s1_finish  <= s0_finish;
        s1_conn    <= s0_conn;
        s1_tag     <= finish_tag;
        s1_outcome <= finish_outcome;
        s1_due     <= finish_due;
        s1_gen     <= finish_gen;
      end
    end
  end

  // Membership RAM
  logic    [1:0] ram_rdata;
  logic          ram_we;
  logic    [1:0] ram_wdata;
  conn_t         ram_waddr;
  logic          s1_write;
  member_e       s1_state_next;

  isz_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(member_e))
  ) u_ram (
      .clk  (clk),
      .re   (s0_take),
      .raddr(s0_conn[ADDR_W-1:0]),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[ADDR_W-1:0]),
      .wdata(ram_wdata)
  );

  assign ram_we    = !init_done || s1_write;
  assign ram_waddr = !init_done ? conn_t'(sweep_addr) : s1_conn;
  assign ram_wdata = init_done ? s1_state_next : M_NONE;

  // Forward the write of the previous operation
  logic    forward_valid;
  conn_t   forward_conn;
  member_e forward_state;
  member_e s1_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
      forward_conn  <= '0;
      forward_state <= M_NONE;
    end else begin
      forward_valid <= s1_valid && s1_write;
      forward_conn  <= s1_conn;
      forward_state <= s1_state_next;
    end
  end

  assign s1_state = forward_valid && forward_conn == s1_conn ? forward_state : member_e'(ram_rdata);

  // Resolve the operation
  logic    [TAGS-1:0] s1_hit;
  logic               s1_rewake;
  finish_e            s1_final;
  logic               s1_push;
  logic               s1_kick;

  always_comb begin
    for (int t = 0; t < TAGS; t++) s1_hit[t] = tag_busy[t] && tag_conn[t] == s1_conn;
  end

  assign s1_rewake = tag_rewake[s1_tag];

  // A wake for a parked connection kicks the pool lists, because a retransmission it may now
  // owe needs no new entry. The connection stays where it is until the lists move it.
  always_comb begin
    s1_final      = FIN_DROP;
    s1_write      = 1'b0;
    s1_state_next = s1_state;
    s1_push       = 1'b0;
    s1_kick       = 1'b0;
    if (s1_valid && s1_finish) begin
      s1_final = s1_outcome;
      if (s1_rewake && (s1_outcome == FIN_DROP || s1_outcome == FIN_POOL_DATA ||
                        s1_outcome == FIN_POOL_REQ)) begin
        s1_final = FIN_REQUEUE;
      end
      s1_push  = s1_final != FIN_DROP;
      s1_write = 1'b1;
      case (s1_final)
        FIN_DROP:                   s1_state_next = M_NONE;
        FIN_POOL_DATA, FIN_POOL_REQ: s1_state_next = M_PARKED;
        default:                    s1_state_next = M_QUEUED;
      endcase
    end else if (s1_valid && s1_state == M_NONE) begin
      s1_final      = FIN_REQUEUE;
      s1_write      = 1'b1;
      s1_state_next = M_QUEUED;
      s1_push       = 1'b1;
    end else if (s1_valid && s1_state == M_PARKED && s1_hit == '0) begin
      s1_write      = 1'b1;
      s1_state_next = M_KICKED;
      s1_push       = 1'b1;
      s1_kick       = 1'b1;
    end
  end

  // Update tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy   <= '0;
      tag_conn   <= '0;
      tag_rewake <= '0;
    end else begin
      if (claim_valid && claim_ready) begin
        tag_busy[tag_free]   <= 1'b1;
        tag_conn[tag_free]   <= claim_conn;
        tag_rewake[tag_free] <= 1'b0;
      end
      if (s1_valid && s1_finish) begin
        tag_busy[s1_tag]   <= 1'b0;
        tag_rewake[s1_tag] <= 1'b0;
      end else if (s1_valid && s1_state != M_NONE) begin
        for (int t = 0; t < TAGS; t++) begin
          if (s1_hit[t]) tag_rewake[t] <= 1'b1;
        end
      end
    end
  end

  // Queue list operations
  op_t out_data;

  isz_fifo #(
      .T    (op_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s1_push),
      .s_ready(out_ready),
      .s_data ('{conn: s1_conn, outcome: s1_final, due: s1_due, gen: s1_gen, kick: s1_kick}),
      .m_valid(op_valid),
      .m_ready(op_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign op_conn    = out_data.conn;
  assign op_outcome = out_data.outcome;
  assign op_due     = out_data.due;
  assign op_gen     = out_data.gen;
  assign op_kick    = out_data.kick;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_out_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_push |-> out_ready);

  a_finish_of_busy_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      finish_valid && finish_ready |-> tag_busy[finish_tag]);

  a_claim_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) claim_valid |-> claim_ready);

  a_in_service_is_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_valid && !s1_finish && s1_hit != '0 |-> s1_state != M_NONE);

  a_claim_once_per_connection :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      claim_valid |-> !(|(tag_busy & {TAGS{1'b1}} & claim_hits(
      claim_conn
  ))));

  a_finish_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      finish_valid && !finish_ready |=> finish_valid && $stable(
      finish_tag
  ));

  function automatic logic [TAGS-1:0] claim_hits(conn_t conn);
    for (int t = 0; t < TAGS; t++) claim_hits[t] = tag_conn[t] == conn;
  endfunction
`endif

endmodule
