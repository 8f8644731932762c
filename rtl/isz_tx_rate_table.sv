// Scheduler rate table

module isz_tx_rate_table #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    localparam int CONNS = CFG.conns,
    localparam int ADDR_W = $clog2(CONNS),
    localparam int WAKE_DEPTH = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     rate_init_done,
    input  logic                     res_valid,
    input  isz_tx_pkg::rate_result_t res,
    input  logic                     read_valid,
    input  isz_pkg::conn_t           read_conn,
    output isz_tx_pkg::rate_t        read_rate,
    output isz_tx_pkg::pace_next_t   read_pace,
    input  logic                     pace_write_valid,
    input  isz_pkg::conn_t           pace_write_conn,
    input  isz_tx_pkg::pace_next_t   pace_write,
    input  logic                     mark_valid,
    input  isz_pkg::conn_t           mark_conn,
    input  logic                     depart_valid,
    input  isz_pkg::conn_t           depart_conn,
    input  isz_pkg::gen_t            depart_gen,
    input  isz_pkg::t1_t             depart_earliest,
    input  logic                     depart_last,
    input  isz_pkg::conn_t           gap_conn,
    output isz_tx_pkg::depart_t      gap,
    input  logic                     far_valid,
    input  isz_pkg::conn_t           far_conn,
    input  logic                     far_tick,
    output logic                     wake_valid,
    input  logic                     wake_ready,
    output isz_pkg::conn_t           wake_conn
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  // Clear every entry after reset
  logic [ADDR_W:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr     <= '0;
      rate_init_done <= 1'b0;
    end else if (!rate_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == (ADDR_W + 1)'(CONNS - 1)) rate_init_done <= 1'b1;
    end
  end

  // Rate entries, written by results only
  rate_t ram_rate;

  isz_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(rate_t))
  ) u_rate (
      .clk  (clk),
      .re   (read_valid),
      .raddr(read_conn[ADDR_W-1:0]),
      .rdata(ram_rate),
      .we   (!rate_init_done || res_valid),
      .waddr(rate_init_done ? res.conn[ADDR_W-1:0] : sweep_addr[ADDR_W-1:0]),
      .wdata(rate_init_done ? res.rate : '0)
  );

  // Next pacing times. The build of a held header writes its T1 plus its interval, which is early
  // when the header before it leaves late, and the departure of the last header of a connection
  // in the release buffer writes the exact time.
  logic       pace_we;
  conn_t      pace_waddr;
  pace_next_t pace_wdata;
  logic       depart_write;
  pace_next_t depart_pace;

  assign depart_write = depart_valid && depart_last;
  assign depart_pace  = '{gen: depart_gen, due: depart_earliest};

  // Keep a departure that loses the write port to a build for the next free cycle. A build or a
  // departure of the same connection replaces it. Only a third write in one cycle, which needs
  // builds in two cycles running, drops the kept one and leaves its connection the earlier time.
  logic       kept_valid;
  conn_t      kept_conn;
  pace_next_t kept_pace;

  always_comb begin
    pace_we    = 1'b1;
    pace_waddr = depart_conn;
    pace_wdata = depart_pace;
    if (!rate_init_done) begin
      pace_waddr = conn_t'(sweep_addr);
      pace_wdata = '0;
    end else if (pace_write_valid) begin
      pace_waddr = pace_write_conn;
      pace_wdata = pace_write;
    end else if (!depart_write) begin
      pace_we    = kept_valid;
      pace_waddr = kept_conn;
      pace_wdata = kept_pace;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid <= 1'b0;
    end else if (pace_write_valid && depart_write && depart_conn != pace_write_conn) begin
      kept_valid <= 1'b1;
    end else if (pace_write_valid) begin
      if (kept_conn == pace_write_conn) kept_valid <= 1'b0;
    end else if (!depart_write || kept_conn == depart_conn) begin
      kept_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pace_write_valid && depart_write && depart_conn != pace_write_conn) begin
      kept_conn <= depart_conn;
      kept_pace <= depart_pace;
    end
  end

  // Bypass a pacing time written or kept in the cycle of the read, because the RAM returns the
  // old word
  logic       pace_bypass;
  pace_next_t pace_bypass_data;
  pace_next_t ram_pace;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_bypass <= 1'b0;
    end else if (read_valid) begin
      pace_bypass <= rate_init_done && ((pace_we && pace_waddr == read_conn) ||
                                        (kept_valid && kept_conn == read_conn));
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) pace_bypass_data <= pace_we && pace_waddr == read_conn ? pace_wdata : kept_pace;
  end

  assign read_pace = pace_bypass ? pace_bypass_data : ram_pace;

  isz_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(pace_next_t))
  ) u_pace (
      .clk  (clk),
      .re   (read_valid),
      .raddr(read_conn[ADDR_W-1:0]),
      .rdata(ram_pace),
      .we   (pace_we),
      .waddr(pace_waddr[ADDR_W-1:0]),
      .wdata(pace_wdata)
  );

  // Earliest next departures, written as paced headers leave and read for
  // the head of the release buffer
  depart_t depart_entry;

  assign depart_entry = '{gen: depart_gen, valid: 1'b1, earliest: depart_earliest};

  isz_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(depart_t))
  ) u_depart (
      .clk  (clk),
      .re   (1'b1),
      .raddr(gap_conn[ADDR_W-1:0]),
      .rdata(gap),
      .we   (!rate_init_done || depart_valid),
      .waddr(rate_init_done ? depart_conn[ADDR_W-1:0] : sweep_addr[ADDR_W-1:0]),
      .wdata(rate_init_done ? depart_entry : '0)
  );

  // Bypass a result written in the cycle of the read
  logic  bypass;
  rate_t bypass_rate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass      <= 1'b0;
      bypass_rate <= '0;
    end else begin
      bypass      <= read_valid && res_valid && res.conn == read_conn;
      bypass_rate <= res.rate;
    end
  end

  assign read_rate = bypass ? bypass_rate : ram_rate;

  // Mark cwnd-blocked connections, and wake one when a result follows the mark
  logic [CONNS-1:0] blocked;
  logic             res_blocked;
  logic             wake_push;
  logic             wake_room;

  assign res_blocked = res_valid && rate_init_done &&
                       (blocked[res.conn[ADDR_W-1:0]] || (mark_valid && mark_conn == res.conn));

  // Leave the mark set when the wake queue is full, so the next result for
  // the connection wakes it. The ACK behind that result also clears
  // tx_blocked and wakes it through the receive path.
  assign wake_push = res_blocked && wake_room;

  // Wake the connections marked far on every tick, one a cycle, looking at eight marks a cycle
  localparam int CHUNK = 8;
  localparam int CHUNK_W = $clog2(CHUNK);
  localparam int CHUNKS = CONNS / CHUNK;
  localparam int CHUNKS_W = $clog2(CHUNKS);

  logic  [   CONNS-1:0] far;
  logic                 sweep_active;
  logic  [CHUNKS_W-1:0] sweep_chunk;
  logic  [   CHUNK-1:0] chunk_marks;
  logic  [ CHUNK_W-1:0] chunk_first;
  logic                 chunk_any;
  logic                 far_push;
  conn_t                far_wake_conn;

  assign chunk_marks = far[sweep_chunk*CHUNK+:CHUNK];
  assign chunk_any   = chunk_marks != '0;

  always_comb begin
    chunk_first = '0;
    for (int k = CHUNK - 1; k >= 0; k--) if (chunk_marks[k]) chunk_first = CHUNK_W'(k);
  end

  assign far_push      = sweep_active && chunk_any && wake_room && !wake_push;
  assign far_wake_conn = conn_t'({sweep_chunk, chunk_first});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far          <= '0;
      sweep_active <= 1'b0;
      sweep_chunk  <= '0;
    end else begin
      if (far_push) far[far_wake_conn[ADDR_W-1:0]] <= 1'b0;
      if (far_valid) far[far_conn[ADDR_W-1:0]] <= 1'b1;
      if (far_tick) begin
        sweep_active <= 1'b1;
        sweep_chunk  <= '0;
      end else if (sweep_active && !chunk_any) begin
        sweep_chunk <= sweep_chunk + 1'b1;
        if (sweep_chunk == CHUNKS_W'(CHUNKS - 1)) sweep_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
    end else begin
      if (mark_valid) blocked[mark_conn[ADDR_W-1:0]] <= 1'b1;
      if (wake_push) blocked[res.conn[ADDR_W-1:0]] <= 1'b0;
    end
  end

  isz_fifo #(
      .T    (conn_t),
      .DEPTH(WAKE_DEPTH)
  ) u_wake (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wake_push || far_push),
      .s_ready(wake_room),
      .s_data (wake_push ? res.conn : far_wake_conn),
      .m_valid(wake_valid),
      .m_ready(wake_ready),
      .m_data (wake_conn),
      // verilator lint_off PINCONNECTEMPTY
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_result_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_valid |-> rate_init_done);

  a_no_depart_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) depart_valid |-> rate_init_done);

  a_no_pace_write_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pace_write_valid |-> rate_init_done);

  a_result_after_mark_wakes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mark_valid && !(res_valid && res.conn == mark_conn) ##1 res_valid && res.conn == $past(
      mark_conn
  ) |-> res_blocked);
`endif

endmodule
