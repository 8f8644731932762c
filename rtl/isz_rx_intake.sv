// Receive header intake

module isz_rx_intake #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int DEPTH = 8,
    parameter int ACQUIRED = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_done,
    input  isz_pkg::time_t               now,
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::params_t             params,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         rx_tvalid,
    output logic                         rx_tready,
    input  logic                 [255:0] rx_tdata,
    input  logic                         rx_tlast,
    input  logic                 [ 63:0] rx_tuser,
    input  isz_rx_pkg::rx_need_t         room,
    output logic                         reserve_valid,
    output isz_rx_pkg::rx_need_t         reserve,
    output logic                         acq_valid,
    input  logic                         acq_ready,
    output isz_pkg::conn_t               acq_conn,
    input  logic                         acq_allow,
    output logic                         evt_valid,
    input  logic                         evt_ready,
    output isz_rx_pkg::rx_evt_t          evt,
    output isz_pkg::cnt_evt_t            cnt
);

  import isz_pkg::*;
  import isz_rx_pkg::*;

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int ACQUIRED_W = $clog2(ACQUIRED + 1);

  typedef enum logic [1:0] {
    BEAT_FIRST  = 2'd0,
    BEAT_SECOND = 2'd1,
    BEAT_SKIP   = 2'd2
  } beat_state_e;

  beat_state_e                     beat_state;
  beat_t                           first_beat;
  logic                            beat_take;
  pkt_type_e                       beat_type;
  logic                            header_done;
  logic                            header_bad;

  logic                            parsed_valid;
  logic                            parsed_bad;
  beat_t                           parsed_hdr;
  hdr_eack_ext_t                   parsed_ext;
  time_t                           parsed_rx_time;

  // Intake reads only the fields that need no context
  // verilator lint_off UNUSEDSIGNAL
  hdr_data_t                       data_view;
  hdr_ack_t                        ack_view;
  // verilator lint_on UNUSEDSIGNAL
  logic          [WIRE_CONN_W-1:0] dst_conn;
  rx_need_t                        need;
  logic                            type_known;
  logic                            conn_known;
  logic                            parsed_good;
  logic                            admit;
  rx_evt_t                         admitted;

  logic                            waiting_ready;
  logic          [    LEVEL_W-1:0] waiting_level;
  logic                            head_valid;
  rx_evt_t                         head;
  logic                            head_credit;
  logic                            head_room;
  logic                            head_drop;
  logic                            acquire;
  logic                            acquired_ready;
  logic          [ ACQUIRED_W-1:0] acquired_level;

  // Hold the stream while the queue could not take the header already parsed
  assign rx_tready = init_done && 32'(waiting_level) + 32'(parsed_valid) < DEPTH;
  assign beat_take = rx_tvalid && rx_tready;
  assign beat_type = pkt_type_e'(rx_tdata[255-:4]);

  // Assemble one header from one beat, or two for an EACK
  always_comb begin
    header_done = 1'b0;
    header_bad  = 1'b0;
    if (beat_take) begin
      case (beat_state)
        BEAT_FIRST: begin
          header_done = rx_tlast && beat_type != PT_EACK;
          header_bad  = (beat_type == PT_EACK) == rx_tlast;
        end
        BEAT_SECOND: begin
          header_done = rx_tlast;
          header_bad  = !rx_tlast;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_state <= BEAT_FIRST;
    end else if (beat_take) begin
      case (beat_state)
        BEAT_FIRST: if (!rx_tlast) beat_state <= beat_type == PT_EACK ? BEAT_SECOND : BEAT_SKIP;
        BEAT_SECOND: beat_state <= rx_tlast ? BEAT_FIRST : BEAT_SKIP;
        default: if (rx_tlast) beat_state <= BEAT_FIRST;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && beat_state == BEAT_FIRST) first_beat <= rx_tdata;
  end

  // Register the assembled header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parsed_valid <= 1'b0;
      parsed_bad   <= 1'b0;
    end else begin
      parsed_valid <= header_done || header_bad;
      parsed_bad   <= header_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (header_done) begin
      parsed_hdr     <= beat_state == BEAT_SECOND ? first_beat : rx_tdata;
      parsed_ext     <= beat_state == BEAT_SECOND ? hdr_eack_ext_t'(rx_tdata) : '0;
      parsed_rx_time <= rx_tuser;
    end
  end

  assign data_view = hdr_data_t'(parsed_hdr);
  assign ack_view  = hdr_ack_t'(parsed_hdr);
  assign dst_conn  = data_view.dst_conn;

  // Name the output slots each packet type may fill
  always_comb begin
    need       = '0;
    type_known = 1'b1;
    case (data_view.ptype)
      PT_PUSH, PT_PULL_REQ: begin
        need.dlv     = 1'b1;
        need.held    = 1'b1;
        need.wake    = 1'b1;
        need.arm     = 1'b1;
        need.reclaim = 1'b1;
      end
      PT_PULL_DATA: begin
        need.cpl  = 1'b1;
        need.fu   = 1'b1;
        need.wake = 1'b1;
        need.arm  = 1'b1;
      end
      PT_RESYNC: begin
        need.held    = 1'b1;
        need.fu      = 1'b1;
        need.wake    = 1'b1;
        need.arm     = 1'b1;
        need.reclaim = 1'b1;
      end
      PT_NACK: begin
        need.fu   = data_view.nack_kind == NK_ORDER_WAIT;
        need.rue  = 1'b1;
        need.arm  = 1'b1;
        need.wake = 1'b1;
      end
      PT_NACK_QUERY: need.wake = 1'b1;
      PT_BACK, PT_EACK: begin
        need.rue  = 1'b1;
        need.arm  = 1'b1;
        need.wake = 1'b1;
      end
      default: type_known = 1'b0;
    endcase
  end

  // Queue every good header, dropping only when the queue is full
  assign conn_known = 32'(dst_conn) < CFG.conns;
  assign parsed_good = parsed_valid && !parsed_bad && type_known && conn_known;
  assign admit = parsed_good && waiting_ready;

  // Precompute what needs no context
  always_comb begin
    admitted              = '0;
    admitted.ptype        = data_view.ptype;
    admitted.conn         = conn_t'(dst_conn);
    admitted.hdr          = parsed_hdr;
    admitted.ext          = parsed_ext;
    admitted.rx_time      = parsed_rx_time;
    admitted.ack_deadline = now + time_t'(params.ack_timeout_ns);
    admitted.reclaim_deadline = now + time_t'(params.reclaim_timeout_ns);
    admitted.rtt_partial  = parsed_rx_time[T1_W-1:0] - ack_view.echo_t1;
    admitted.delay_ns     = 32'(data_view.delay) * 32'd1000;
    admitted.need         = need;
  end

  isz_fifo #(
      .T    (rx_evt_t),
      .DEPTH(DEPTH)
  ) u_waiting (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(admit),
      .s_ready(waiting_ready),
      .s_data (admitted),
      .m_valid(head_valid),
      .m_ready(head_drop || acquire),
      .m_data (head),
      .level  (waiting_level)
  );

  // Drop a head that has no ULP credit, so the ULP never stalls the stream. Wait for the other
  // FIFOs, which drain on their own.
  assign head_credit   = !(head.need.dlv && !room.dlv) && !(head.need.cpl && !room.cpl);
  assign head_room     = (head.need & ~room) == '0;
  assign head_drop     = head_valid && !head_credit;
  assign acq_valid     = head_valid && head_room && acq_allow && acquired_ready;
  assign acq_conn      = head.conn;
  assign acquire       = acq_valid && acq_ready;

  assign reserve_valid = acquire;
  assign reserve       = head.need;

  always_comb begin
    cnt = '0;
    cnt[CNT_RX_PACKETS] = parsed_valid;
    cnt[CNT_RX_DROP_BAD_CONN] = parsed_valid && (parsed_bad || !type_known || !conn_known);
    cnt[CNT_RX_DROP_NO_SLOT] = head_drop;
  end

  // Hold acquired headers for their grants
  isz_fifo #(
      .T    (rx_evt_t),
      .DEPTH(ACQUIRED)
  ) u_acquired (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(acquire),
      .s_ready(acquired_ready),
      .s_data (head),
      .m_valid(evt_valid),
      .m_ready(evt_ready),
      .m_data (evt),
      .level  (acquired_level)
  );

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_queue_levels :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(waiting_level) <= DEPTH && 32'(acquired_level) <= ACQUIRED);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      parsed_good |-> waiting_ready);

  a_acquire_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acq_valid && !acq_ready |=> acq_valid && $stable(acq_conn));

  a_acquire_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acq_valid |-> head_credit);

  a_parsed_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(header_done && header_bad));
`endif

endmodule
