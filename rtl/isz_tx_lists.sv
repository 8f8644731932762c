// Scheduler lists and membership

module isz_tx_lists #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    localparam int CONNS = CFG.conns,
    localparam int ADDR_W = $clog2(CONNS),
    localparam int TAG_W = isz_tx_pkg::EVENT_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    init_done,
    output logic                                    lists_init_done,
    // Only the request reserve of params is read
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::params_t                        params,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [isz_pkg::POOL_W:0] desc_level,
    input  logic                                    data_wake_valid,
    output logic                                    data_wake_ready,
    input  isz_pkg::conn_t                          data_wake_conn,
    input  logic                                    ack_wake_valid,
    output logic                                    ack_wake_ready,
    input  isz_pkg::conn_t                          ack_wake_conn,
    output logic                                    event_valid,
    input  logic                                    event_ready,
    output isz_pkg::conn_t                          event_conn,
    output logic                                    event_ack,
    output logic                [        TAG_W-1:0] event_tag,
    input  logic                                    finish_valid,
    output logic                                    finish_ready,
    input  logic                                    finish_ack,
    input  logic                [        TAG_W-1:0] finish_tag,
    input  isz_tx_pkg::finish_e                     finish_outcome,
    input  isz_pkg::t1_t                            finish_due,
    input  isz_pkg::gen_t                           finish_gen,
    output logic                                    insert_valid,
    input  logic                                    insert_ready,
    output isz_pkg::conn_t                          insert_conn,
    output isz_pkg::t1_t                            insert_due,
    output isz_pkg::gen_t                           insert_gen,
    input  logic                                    cal_ready_valid,
    input  isz_pkg::conn_t                          cal_ready_conn
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  // Keep data and ACK membership apart
  logic                data_init_done;
  logic                ack_init_done;
  logic                data_claim_ready;
  logic                ack_claim_ready;
  logic    [TAG_W-1:0] data_claim_tag;
  logic    [TAG_W-1:0] ack_claim_tag;
  logic                data_finish_ready;
  logic                ack_finish_ready;
  logic                data_op_valid;
  logic                data_op_ready;
  conn_t               data_op_conn;
  finish_e             data_op_outcome;
  t1_t                 data_op_due;
  gen_t                data_op_gen;
  logic                data_op_kick;
  logic                ack_op_valid;
  conn_t               ack_op_conn;
  finish_e             ack_op_outcome;
  // The ACK class is never put in the calendar or parked, so ack_op_due, ack_op_gen and
  // ack_op_kick are not read
  // verilator lint_off UNUSEDSIGNAL
  t1_t                 ack_op_due;
  gen_t                ack_op_gen;
  logic                ack_op_kick;
  // verilator lint_on UNUSEDSIGNAL
  logic                data_claim;
  logic                ack_claim;

  isz_tx_member #(
      .CONNS(CONNS)
  ) u_data_member (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (data_init_done),
      .wake_valid    (data_wake_valid && init_done),
      .wake_ready    (data_wake_ready),
      .wake_conn     (data_wake_conn),
      .claim_ready   (data_claim_ready),
      .claim_valid   (data_claim),
      .claim_conn    (event_conn),
      .claim_tag     (data_claim_tag),
      .finish_valid  (finish_valid && !finish_ack),
      .finish_ready  (data_finish_ready),
      .finish_tag    (finish_tag),
      .finish_outcome(finish_outcome),
      .finish_due    (finish_due),
      .finish_gen    (finish_gen),
      .op_valid      (data_op_valid),
      .op_ready      (data_op_ready),
      .op_conn       (data_op_conn),
      .op_outcome    (data_op_outcome),
      .op_due        (data_op_due),
      .op_gen        (data_op_gen),
      .op_kick       (data_op_kick)
  );

  isz_tx_member #(
      .CONNS(CONNS)
  ) u_ack_member (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (ack_init_done),
      .wake_valid    (ack_wake_valid && init_done),
      .wake_ready    (ack_wake_ready),
      .wake_conn     (ack_wake_conn),
      .claim_ready   (ack_claim_ready),
      .claim_valid   (ack_claim),
      .claim_conn    (event_conn),
      .claim_tag     (ack_claim_tag),
      .finish_valid  (finish_valid && finish_ack),
      .finish_ready  (ack_finish_ready),
      .finish_tag    (finish_tag),
      .finish_outcome(finish_outcome),
      .finish_due    ('0),
      .finish_gen    ('0),
      .op_valid      (ack_op_valid),
      .op_ready      (1'b1),
      .op_conn       (ack_op_conn),
      .op_outcome    (ack_op_outcome),
      .op_due        (ack_op_due),
      .op_gen        (ack_op_gen),
      .op_kick       (ack_op_kick)
  );

  assign lists_init_done = data_init_done && ack_init_done;
  assign finish_ready    = finish_ack ? ack_finish_ready : data_finish_ready;

  // Data lists share one link RAM
  logic  ready_valid;
  conn_t ready_head;
  logic  ready_pop;
  logic  ready_append;
  conn_t ready_append_head;
  logic  ready_link_we;
  conn_t ready_link_waddr;
  conn_t ready_link_wdata;

  logic  pool_data_valid;
  conn_t pool_data_head;
  logic  pool_data_pop;
  logic  pool_data_append;
  logic  pool_data_link_we;
  conn_t pool_data_link_waddr;
  conn_t pool_data_link_wdata;

  logic  pool_req_valid;
  conn_t pool_req_head;
  logic  pool_req_pop;
  logic  pool_req_append;
  logic  pool_req_link_we;
  conn_t pool_req_link_waddr;
  conn_t pool_req_link_wdata;

  conn_t data_link_rdata;
  logic  data_link_re;
  conn_t data_link_raddr;
  logic  data_link_we;
  conn_t data_link_waddr;
  conn_t data_link_wdata;

  isz_tx_list u_ready (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (ready_valid),
      .head       (ready_head),
      .pop        (ready_pop),
      .link_rdata (data_link_rdata),
      .append     (ready_append),
      .append_head(ready_append_head),
      .append_tail(ready_append_head),
      .link_we    (ready_link_we),
      .link_waddr (ready_link_waddr),
      .link_wdata (ready_link_wdata)
  );

  isz_tx_list u_pool_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (pool_data_valid),
      .head       (pool_data_head),
      .pop        (pool_data_pop),
      .link_rdata (data_link_rdata),
      .append     (pool_data_append),
      .append_head(data_op_conn),
      .append_tail(data_op_conn),
      .link_we    (pool_data_link_we),
      .link_waddr (pool_data_link_waddr),
      .link_wdata (pool_data_link_wdata)
  );

  isz_tx_list u_pool_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (pool_req_valid),
      .head       (pool_req_head),
      .pop        (pool_req_pop),
      .link_rdata (data_link_rdata),
      .append     (pool_req_append),
      .append_head(data_op_conn),
      .append_tail(data_op_conn),
      .link_we    (pool_req_link_we),
      .link_waddr (pool_req_link_waddr),
      .link_wdata (pool_req_link_wdata)
  );

  // Track the pool list tails
  conn_t pool_data_tail;
  conn_t pool_req_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_data_tail <= '0;
      pool_req_tail  <= '0;
    end else begin
      if (pool_data_append) pool_data_tail <= data_op_conn;
      if (pool_req_append) pool_req_tail <= data_op_conn;
    end
  end

  // A kick moves every waiter up to the tail of the moment, entries or not. The ones still
  // short of an entry park again behind that tail, so the flush ends.
  logic  kick;
  logic  flush_data;
  logic  flush_req;
  conn_t flush_data_last;
  conn_t flush_req_last;
  logic  data_tail_leaving;
  logic  req_tail_leaving;

  assign kick              = data_op_valid && data_op_ready && data_op_kick;
  assign data_tail_leaving = pool_data_pop && pool_data_head == pool_data_tail;
  assign req_tail_leaving  = pool_req_pop && pool_req_head == pool_req_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_data      <= 1'b0;
      flush_req       <= 1'b0;
      flush_data_last <= '0;
      flush_req_last  <= '0;
    end else begin
      if (kick && pool_data_valid && !data_tail_leaving) begin
        flush_data      <= 1'b1;
        flush_data_last <= pool_data_tail;
      end else if (pool_data_pop && pool_data_head == flush_data_last) begin
        flush_data <= 1'b0;
      end
      if (kick && pool_req_valid && !req_tail_leaving) begin
        flush_req      <= 1'b1;
        flush_req_last <= pool_req_tail;
      end else if (pool_req_pop && pool_req_head == flush_req_last) begin
        flush_req <= 1'b0;
      end
    end
  end

  // Move pool waiters back one at a time while entries are free
  logic  move_valid;
  conn_t move_conn;
  logic  move_take;
  logic  pool_pop;

  assign pool_pop = !ready_pop && !move_valid;
  assign pool_data_pop = pool_pop && pool_data_valid && (desc_level != '0 || flush_data);
  assign pool_req_pop  = pool_pop && !pool_data_pop && pool_req_valid &&
                         (desc_level > params.desc_req_reserve || flush_req);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid <= 1'b0;
      move_conn  <= '0;
    end else begin
      if (pool_data_pop || pool_req_pop) begin
        move_valid <= 1'b1;
        move_conn  <= pool_data_pop ? pool_data_head : pool_req_head;
      end else if (move_take) begin
        move_valid <= 1'b0;
      end
    end
  end

  // Share the list appends, calendar first
  logic data_op_list;

  assign move_take = move_valid && !cal_ready_valid;
  assign data_op_list = data_op_valid && data_op_outcome != FIN_CALENDAR;
  assign data_op_ready     = data_op_outcome == FIN_CALENDAR ? insert_ready :
                             !cal_ready_valid && !move_valid;

  assign ready_append      = cal_ready_valid || move_take ||
                             (data_op_list && data_op_ready && data_op_outcome == FIN_REQUEUE);
  assign ready_append_head = cal_ready_valid ? cal_ready_conn :
                             move_take ? move_conn : data_op_conn;
  assign pool_data_append = data_op_list && data_op_ready && data_op_outcome == FIN_POOL_DATA;
  assign pool_req_append = data_op_list && data_op_ready && data_op_outcome == FIN_POOL_REQ;

  assign insert_valid = data_op_valid && data_op_outcome == FIN_CALENDAR;
  assign insert_conn = data_op_conn;
  assign insert_due = data_op_due;
  assign insert_gen = data_op_gen;

  always_comb begin
    data_link_we    = 1'b1;
    data_link_waddr = ready_link_waddr;
    data_link_wdata = ready_link_wdata;
    if (pool_data_link_we) begin
      data_link_waddr = pool_data_link_waddr;
      data_link_wdata = pool_data_link_wdata;
    end else if (pool_req_link_we) begin
      data_link_waddr = pool_req_link_waddr;
      data_link_wdata = pool_req_link_wdata;
    end else if (!ready_link_we) begin
      data_link_we = 1'b0;
    end
  end

  assign data_link_re    = ready_pop || pool_data_pop || pool_req_pop;
  assign data_link_raddr = ready_pop ? ready_head : pool_data_pop ? pool_data_head : pool_req_head;

  isz_ram_1r1w #(
      .DEPTH         (CONNS),
      .WIDTH         ($bits(conn_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_data_link (
      .clk  (clk),
      .re   (data_link_re),
      .raddr(data_link_raddr[ADDR_W-1:0]),
      .rdata(data_link_rdata),
      .we   (data_link_we),
      .waddr(data_link_waddr[ADDR_W-1:0]),
      .wdata(data_link_wdata)
  );

  // ACK list with its own link RAM
  logic  ack_valid;
  conn_t ack_head;
  logic  ack_pop;
  logic  ack_link_we;
  conn_t ack_link_waddr;
  conn_t ack_link_wdata;
  conn_t ack_link_rdata;

  isz_tx_list u_ack (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (ack_valid),
      .head       (ack_head),
      .pop        (ack_pop),
      .link_rdata (ack_link_rdata),
      .append     (ack_op_valid),
      .append_head(ack_op_conn),
      .append_tail(ack_op_conn),
      .link_we    (ack_link_we),
      .link_waddr (ack_link_waddr),
      .link_wdata (ack_link_wdata)
  );

  isz_ram_1r1w #(
      .DEPTH         (CONNS),
      .WIDTH         ($bits(conn_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ack_link (
      .clk  (clk),
      .re   (ack_pop),
      .raddr(ack_head[ADDR_W-1:0]),
      .rdata(ack_link_rdata),
      .we   (ack_link_we),
      .waddr(ack_link_waddr[ADDR_W-1:0]),
      .wdata(ack_link_wdata)
  );

  // Issue events, ACK list first
  logic ack_offer;
  logic data_offer;

  assign ack_offer   = init_done && ack_valid && ack_claim_ready;
  assign data_offer  = init_done && ready_valid && data_claim_ready;
  assign event_valid = ack_offer || data_offer;
  assign event_ack   = ack_offer;
  assign event_conn  = ack_offer ? ack_head : ready_head;
  assign event_tag   = ack_offer ? ack_claim_tag : data_claim_tag;
  assign ack_claim   = event_valid && event_ready && ack_offer;
  assign data_claim  = event_valid && event_ready && !ack_offer;
  assign ack_pop     = ack_claim;
  assign ready_pop   = data_claim;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Track which connections sit on a data list or the ACK list
  logic  [CONNS-1:0] on_data_list;
  logic  [CONNS-1:0] on_ack_list;
  logic              data_append_one;
  conn_t             data_append_conn;

  assign data_append_one  = move_take || (data_op_valid && data_op_ready && !data_op_kick &&
                                           data_op_outcome != FIN_DROP);
  assign data_append_conn = move_take ? move_conn : data_op_conn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_data_list <= '0;
      on_ack_list  <= '0;
    end else begin
      if (data_claim) on_data_list[event_conn[ADDR_W-1:0]] <= 1'b0;
      if (data_append_one && !move_take) on_data_list[data_append_conn[ADDR_W-1:0]] <= 1'b1;
      if (ack_claim) on_ack_list[ack_head[ADDR_W-1:0]] <= 1'b0;
      if (ack_op_valid) on_ack_list[ack_op_conn[ADDR_W-1:0]] <= 1'b1;
    end
  end

  a_one_data_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_op_valid && data_op_ready && !data_op_kick |->
      !on_data_list[data_op_conn[ADDR_W-1:0]]);

  a_kick_only_drops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_op_valid && data_op_kick |-> data_op_outcome == FIN_DROP);

  a_flush_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!flush_data || pool_data_valid) && (!flush_req || pool_req_valid));

  a_claim_from_data_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_claim |-> on_data_list[event_conn[ADDR_W-1:0]]);

  a_calendar_hands_listed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cal_ready_valid |-> on_data_list[cal_ready_conn[ADDR_W-1:0]]);

  a_move_from_data_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      move_take |-> on_data_list[move_conn[ADDR_W-1:0]]);

  a_one_ack_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_op_valid |-> !on_ack_list[ack_op_conn[ADDR_W-1:0]]);

  a_claim_from_ack_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_claim |-> on_ack_list[ack_head[ADDR_W-1:0]]);

  a_ack_requeue_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_op_valid |-> ack_op_outcome == FIN_REQUEUE);

  a_one_link_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {ready_link_we, pool_data_link_we, pool_req_link_we}
  ));

  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_valid && !event_ready |=> event_valid);
`endif

endmodule
