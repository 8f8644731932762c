// Receive header intake

module isz_rx_intake #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int DEPTH = 8,
    parameter int ACQUIRED = 4,
    localparam int EVENT_W = $clog2(DEPTH + ACQUIRED)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_done,
    input  isz_pkg::time_t               now,
    // Intake reads only the two timeouts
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
    // Acquired events in order, with the fields that place them
    output logic                         evt_valid,
    input  logic                         evt_ready,
    output logic                 [EVENT_W-1:0] evt_slot,
    output isz_rx_pkg::rx_key_t          evt_key,
    // Event reads, one cycle after the enable
    input  logic                         evt_re,
    input  logic                 [EVENT_W-1:0] evt_read_slot,
    output isz_rx_pkg::rx_evt_t          evt,
    // Events finished with
    input  logic                         done_valid,
    input  logic                 [EVENT_W-1:0] done_slot,
    // Ending NACKs taken and not yet decided
    output isz_pkg::nack_end_t   [isz_pkg::NACK_ENDS-1:0] nack_ends,
    output isz_pkg::cnt_evt_t            cnt
);

  import isz_pkg::*;
  import isz_rx_pkg::*;

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int ACQUIRED_W = $clog2(ACQUIRED + 1);
  localparam int EVENTS = DEPTH + ACQUIRED;

  typedef logic [EVENT_W-1:0] event_t;

  // Queued header: its place in the event RAM, the fields stage A reads and the output slots
  typedef struct packed {
    event_t   slot;
    rx_key_t  key;
    rx_need_t need;
  } waiting_t;

  typedef struct packed {
    event_t  slot;
    rx_key_t key;
  } acquired_t;

  typedef enum logic [1:0] {
    BEAT_FIRST  = 2'd0,
    BEAT_SECOND = 2'd1,
    BEAT_SKIP   = 2'd2
  } beat_state_e;

  beat_state_e                     beat_state;
  beat_t                           first_beat;
  logic          [           63:0] first_time;
  logic                            beat_take;
  pkt_type_e                       beat_type;
  logic                            header_done;
  logic                            header_bad;

  logic                            parsed_valid;
  logic                            parsed_bad;
  beat_t                           parsed_hdr;
  hdr_eack_ext_t                   parsed_ext;
  time_t                           parsed_rx_time;

  // The packet types share one beat, and each view reads only its own fields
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
  rx_key_t                         admitted_key;
  waiting_t                        admitted_waiting;
  acquired_t                       acquired;
  acquired_t                       acquired_head;

  logic                            waiting_ready;
  logic          [    LEVEL_W-1:0] waiting_level;
  logic                            head_valid;
  waiting_t                        head;
  logic                            head_credit;
  logic                            head_room;
  logic                            head_drop;
  logic                            acquire;
  logic                            acquired_ready;
  logic          [ ACQUIRED_W-1:0] acquired_level;

  localparam int END_PTR_W = $clog2(NACK_ENDS);

  // Ending NACKs, from the cycle after their handshake until stage C has decided them. Only the
  // kind, attempt, connection, RSN and ITT index of beat_view are read.
  // verilator lint_off UNUSEDSIGNAL
  hdr_data_t                       beat_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                            beat_ends;
  logic                            parsed_ends;
  logic          [  NACK_ENDS-1:0] end_valid;
  conn_t                           end_conn      [NACK_ENDS];
  pidx_t                           end_itt       [NACK_ENDS];
  rsn_t                            end_rsn       [NACK_ENDS];
  logic          [  END_PTR_W-1:0] end_head;
  logic          [  END_PTR_W-1:0] end_tail;
  logic                            end_pop;

  // Hold the stream while the queue could not take the header already parsed, and while the
  // table of ending NACKs is full
  assign rx_tready = init_done && 32'(waiting_level) + 32'(parsed_valid) < DEPTH &&
      !end_valid[end_tail];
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
    if (beat_take && beat_state == BEAT_FIRST) begin
      first_beat <= rx_tdata;
      first_time <= rx_tuser;
    end
  end

  // Post a CIE NACK, or an RNR NACK of the last attempt, as its beat is taken. The scheduler's
  // build stage compares each push copy with the table, because a transmit event that holds the
  // lock ahead of the NACK would resend the copy from a context the NACK has not reached.
  assign beat_view = hdr_data_t'(rx_tdata);
  assign beat_ends = header_done && beat_state == BEAT_FIRST && beat_type == PT_NACK &&
      (beat_view.nack_kind == NK_CIE || (beat_view.nack_kind == NK_RNR &&
      beat_view.attempt == attempt_t'(RNR_RETRY_LIMIT))) && 32'(beat_view.dst_conn) < CFG.conns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= '0;
      end_head  <= '0;
      end_tail  <= '0;
    end else begin
      if (beat_ends) begin
        end_valid[end_tail] <= 1'b1;
        end_tail            <= end_tail + 1'b1;
      end
      if (end_pop) begin
        end_valid[end_head] <= 1'b0;
        end_head            <= end_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_ends) begin
      end_conn[end_tail] <= conn_t'(beat_view.dst_conn);
      end_itt[end_tail]  <= pidx_t'(beat_view.itt_idx);
      end_rsn[end_tail]  <= beat_view.rsn;
    end
  end

  always_comb begin
    for (int i = 0; i < NACK_ENDS; i++) begin
      nack_ends[i].valid   = end_valid[i];
      nack_ends[i].conn    = end_conn[i];
      nack_ends[i].itt_idx = end_itt[i];
      nack_ends[i].rsn     = end_rsn[i];
    end
  end

  // Register the assembled header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parsed_valid <= 1'b0;
      parsed_bad   <= 1'b0;
      parsed_ends  <= 1'b0;
    end else begin
      parsed_valid <= header_done || header_bad;
      parsed_bad   <= header_bad;
      parsed_ends  <= beat_ends;
    end
  end

  always_ff @(posedge clk) begin
    if (header_done) begin
      parsed_hdr     <= beat_state == BEAT_SECOND ? first_beat : rx_tdata;
      parsed_ext     <= beat_state == BEAT_SECOND ? hdr_eack_ext_t'(rx_tdata) : '0;
      // Take the receive time from the first beat, as the MAC gives it only there
      parsed_rx_time <= beat_state == BEAT_SECOND ? first_time : rx_tuser;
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
      // Reserve a follow-up place for an ending NACK, whose receipt walk lifts the resend hold,
      // and for a NACK of a retried copy, whose arrival no received bit shows. An RNR NACK of a
      // first copy reserves nothing.
      PT_NACK: begin
        need.fu   = data_view.nack_kind == NK_ORDER_WAIT || data_view.nack_kind == NK_CIE ||
            (data_view.nack_kind == NK_RNR && data_view.attempt != '0);
        need.rue  = 1'b1;
        need.arm  = 1'b1;
        need.wake = 1'b1;
      end
      PT_NACK_QUERY: need.wake = 1'b1;
      PT_BACK, PT_EACK: begin
        need.fu   = ack_view.retry_valid;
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

  always_comb begin
    admitted_key             = '0;
    admitted_key.ptype       = data_view.ptype;
    admitted_key.conn        = conn_t'(dst_conn);
    admitted_key.retry       = data_view.retry;
    admitted_key.psn         = data_view.psn;
    admitted_key.req_window  = data_view.req_window;
    admitted_key.code        = data_view.code;
    admitted_key.nack_kind   = data_view.nack_kind;
    admitted_key.itt_idx     = data_view.itt_idx;
    admitted_key.rcv_base    = ack_view.rcv_base;
    admitted_key.ack_base    = ack_view.ack_base;
    admitted_key.req_base    = ack_view.req_base;
    admitted_key.residence   = ack_view.residence;
    admitted_key.rtt_partial = admitted.rtt_partial;
    admitted_key.delay_ns    = admitted.delay_ns;
  end

  // Take the lowest free event place
  logic   [EVENTS-1:0] event_busy;
  event_t              event_free;
  logic                event_any_free;

  always_comb begin
    event_free     = '0;
    event_any_free = 1'b0;
    for (int i = EVENTS - 1; i >= 0; i--) begin
      if (!event_busy[i]) begin
        event_free     = event_t'(i);
        event_any_free = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_busy <= '0;
    end else begin
      if (admit) event_busy[event_free] <= 1'b1;
      if (head_drop) event_busy[head.slot] <= 1'b0;
      if (done_valid) event_busy[done_slot] <= 1'b0;
    end
  end

  // Mark the place of an ending NACK. Such a NACK needs no ULP credit, so it is never dropped at
  // the head, and the places leave stage C in table order.
  logic [EVENTS-1:0] event_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_ends <= '0;
    else if (admit) event_ends[event_free] <= parsed_ends;
  end

  assign end_pop = done_valid && event_ends[done_slot];

  // Keep each event once, for stage C
  logic [$bits(rx_evt_t)-1:0] evt_word;

  isz_ram_1r1w #(
      .DEPTH         (EVENTS),
      .WIDTH         ($bits(rx_evt_t)),
      .MACRO_MIN_BITS(1024)
  ) u_events (
      .clk  (clk),
      .re   (evt_re),
      .raddr(evt_read_slot),
      .rdata(evt_word),
      .we   (admit),
      .waddr(event_free),
      .wdata(admitted)
  );

  assign evt = rx_evt_t'(evt_word);

  // Queue the place, placing fields and needs of each waiting header
  assign admitted_waiting.slot = event_free;
  assign admitted_waiting.key  = admitted_key;
  assign admitted_waiting.need = admitted.need;

  isz_fifo_ram #(
      .T             (waiting_t),
      .DEPTH         (DEPTH),
      .MACRO_MIN_BITS(1024)
  ) u_waiting (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(admit),
      .s_ready(waiting_ready),
      .s_data (admitted_waiting),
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
  assign acq_conn      = head.key.conn;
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
  assign acquired.slot = head.slot;
  assign acquired.key  = head.key;

  isz_fifo_ram #(
      .T             (acquired_t),
      .DEPTH         (ACQUIRED),
      .MACRO_MIN_BITS(1024)
  ) u_acquired (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(acquire),
      .s_ready(acquired_ready),
      .s_data (acquired),
      .m_valid(evt_valid),
      .m_ready(evt_ready),
      .m_data (acquired_head),
      .level  (acquired_level)
  );

  assign evt_slot = acquired_head.slot;
  assign evt_key  = acquired_head.key;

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

  a_event_place_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) admit |-> event_any_free);

  a_event_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_valid |-> event_busy[done_slot] && !(head_drop && head.slot == done_slot));

  a_ending_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) parsed_ends |-> admit);

  a_ending_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_pop |-> end_valid[end_head]);

  a_ending_reserves_follow_up :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) parsed_ends |-> need.fu);

  a_ending_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_drop |-> !event_ends[head.slot]);

  a_parsed_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(header_done && header_bad));
`endif

endmodule
