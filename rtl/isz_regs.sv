// Registers, connection commands and error queue

module isz_regs #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter int NUM_ERRQ = 4,
    parameter int ERRQ_DEPTH = 64
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     init_done,
    // AXI4-Lite
    input  logic                                     s_axil_awvalid,
    output logic                                     s_axil_awready,
    input  logic                    [          15:0] s_axil_awaddr,
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [           2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     s_axil_wvalid,
    output logic                                     s_axil_wready,
    input  logic                    [          31:0] s_axil_wdata,
    input  logic                    [           3:0] s_axil_wstrb,
    output logic                                     s_axil_bvalid,
    input  logic                                     s_axil_bready,
    output logic                    [           1:0] s_axil_bresp,
    input  logic                                     s_axil_arvalid,
    output logic                                     s_axil_arready,
    input  logic                    [          15:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [           2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     s_axil_rvalid,
    input  logic                                     s_axil_rready,
    output logic                    [          31:0] s_axil_rdata,
    output logic                    [           1:0] s_axil_rresp,
    output logic                                     irq,
    // Parameters
    output isz_pkg::params_t                         params,
    output isz_rue_pkg::rue_param_t                  rue_params,
    // Context store, configuration port
    output logic                                     acq_valid,
    input  logic                                     acq_ready,
    output isz_pkg::conn_t                           acq_conn,
    input  logic                                     gnt_valid,
    input  isz_pkg::conn_t                           gnt_conn,
    // Commands read the control and congestion segments and a few fields for the result
    /* verilator lint_off UNUSEDSIGNAL */
    input  isz_pkg::ctx_t                            gnt_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     rel_valid,
    output isz_pkg::conn_t                           rel_conn,
    output isz_pkg::seg_mask_t                       rel_mask,
    output isz_pkg::ctx_t                            rel_ctx,
    // Teardown walks
    output logic                                     teardown_valid,
    input  logic                                     teardown_ready,
    output isz_pkg::conn_t                           teardown_conn,
    output logic                                     setup_valid,
    output isz_pkg::conn_t                           setup_conn,
    output isz_pkg::gen_t                            setup_gen,
    // Status inputs
    input  isz_pkg::cnt_evt_t                        cnt,
    input  logic                    [  NUM_ERRQ-1:0] errq_valid,
    input  isz_pkg::errq_entry_t    [  NUM_ERRQ-1:0] errq,
    input  logic                    [isz_pkg::POOL_W:0] desc_level,
    input  logic                    [isz_pkg::POOL_W:0] itt_level,
    input  logic                    [isz_pkg::POOL_W:0] ttt_level
);

  import isz_pkg::*;

  localparam int POOL_DEPTH = pool_entries(CFG);
  localparam int RUE_WORDS = ($bits(isz_rue_pkg::rue_param_t) + 31) / 32;

  // Register addresses
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CONFIG = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_CONTROL = 16'h0010;
  localparam logic [15:0] A_CMD_PEER = 16'h0100;
  localparam logic [15:0] A_CMD_FLAGS = 16'h0104;
  localparam logic [15:0] A_CMD_CWND = 16'h0108;
  localparam logic [15:0] A_CMD_FABRIC = 16'h010C;
  localparam logic [15:0] A_CMD_ENDPOINT = 16'h0110;
  localparam logic [15:0] A_COMMAND = 16'h0114;
  localparam logic [15:0] A_RES_CTL = 16'h0120;
  localparam logic [15:0] A_RES_NEXT_PSN = 16'h0124;
  localparam logic [15:0] A_RES_NEXT_REQ_PSN = 16'h0128;
  localparam logic [15:0] A_RES_PEER_RCV = 16'h012C;
  localparam logic [15:0] A_RES_PEER_ACK = 16'h0130;
  localparam logic [15:0] A_RES_PEER_REQ = 16'h0134;
  localparam logic [15:0] A_RES_RCV_BASE = 16'h0138;
  localparam logic [15:0] A_RES_ACK_BASE = 16'h013C;
  localparam logic [15:0] A_RES_REQ_BASE = 16'h0140;
  localparam logic [15:0] A_CMD_SEND_PSN = 16'h0150;
  localparam logic [15:0] A_CMD_SEND_REQ_PSN = 16'h0154;
  localparam logic [15:0] A_CMD_RECV_PSN = 16'h0158;
  localparam logic [15:0] A_CMD_RECV_REQ_PSN = 16'h015C;
  localparam logic [15:0] A_PARAM_BASE = 16'h0200;
  localparam logic [15:0] A_RUE_BASE = 16'h0300;
  localparam logic [15:0] A_RUE_END = 16'h0400;
  localparam logic [15:0] A_DESC_LEVEL = 16'h0400;
  localparam logic [15:0] A_ITT_LEVEL = 16'h0404;
  localparam logic [15:0] A_TTT_LEVEL = 16'h0408;
  localparam logic [15:0] A_ERRQ_COUNT = 16'h0500;
  localparam logic [15:0] A_ERRQ_CTRL = 16'h0504;
  localparam logic [15:0] A_ERRQ_POP = 16'h0508;
  localparam logic [15:0] A_ERRQ_DATA0 = 16'h0510;
  localparam logic [15:0] A_ERRQ_DATA1 = 16'h0514;
  localparam logic [15:0] A_ERRQ_DATA2 = 16'h0518;
  localparam logic [15:0] A_ERRQ_DATA3 = 16'h051C;
  localparam logic [15:0] A_COUNTER_BASE = 16'h0600;

  localparam logic [31:0] BLOCK_ID = 32'h4953_5A00;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;
  localparam int NUM_PARAMS = 11;
  localparam logic [31:0] CWND_MASK = 32'(2 ** CWND_W - 1);
  localparam logic [31:0] TARGET_MASK = 32'(2 ** isz_rue_pkg::TARGET_W - 1);

  typedef enum logic [3:0] {
    OPC_NONE = 4'd0,
    OPC_SETUP = 4'd1,
    OPC_MODIFY = 4'd2,
    OPC_TEARDOWN = 4'd3,
    OPC_READ = 4'd4
  } opcode_e;

  // Bus access
  logic        wr_valid;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic        wr_done;
  logic        wr_error;
  logic        rd_valid;
  logic [15:0] rd_addr;
  logic        rd_done;
  logic [31:0] rd_data;
  logic        rd_error;

  isz_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (init_done),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  // Byte-lane merge
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  function automatic psn_t merge_psn(psn_t old, logic [31:0] data, logic [3:0] strb);
    return psn_t'(merge({8'b0, old}, data, strb));
  endfunction

  function automatic logic [NUM_PARAMS-1:0][31:0] param_defaults();
    logic [NUM_PARAMS-1:0][31:0] words;
    words[0]  = 32'd8;
    words[1]  = 32'd2000;
    words[2]  = 32'd4000;
    words[3]  = 32'd20000;
    words[4]  = 32'd10000;
    words[5]  = 32'd7;
    words[6]  = 32'd50000;
    words[7]  = 32'd10000000;
    words[8]  = 32'(POOL_DEPTH / 8);
    words[9]  = 32'(POOL_DEPTH / 8);
    words[10] = 32'(POOL_DEPTH / 4);
    return words;
  endfunction

  // Implemented bits of each parameter word
  function automatic logic [31:0] param_mask(logic [7:0] index);
    case (index)
      8'd0:    return 32'h0000_00FF;
      8'd5:    return 32'(2 ** RETX_W - 1);
      8'd7:    return 32'hFFFF_FFFF;
      8'd8, 8'd9, 8'd10: return 32'(2 ** (POOL_W + 1) - 1);
      default: return 32'h00FF_FFFF;
    endcase
  endfunction

  // Implemented bits of each rate-update word, from the reserved fields of rue_param_t
  function automatic logic [31:0] rue_mask(logic [7:0] index);
    isz_rue_pkg::rue_param_t ones;
    logic [RUE_WORDS-1:0][31:0] words;
    ones = '1;
    ones.reserved0 = '0;
    ones.reserved1 = '0;
    ones.reserved4 = '0;
    words = (RUE_WORDS * 32)'(ones);
    return words[index];
  endfunction

  // Staging registers and parameter words
  logic [15:0]                 cmd_peer;
  logic                        cmd_ordered;
  logic [31:0]                 cmd_cwnd;
  logic [31:0]                 cmd_fabric;
  logic [31:0]                 cmd_endpoint;
  psn_t                        cmd_send_psn;
  psn_t                        cmd_send_req_psn;
  psn_t                        cmd_recv_psn;
  psn_t                        cmd_recv_req_psn;
  logic                        irq_enable;
  logic [NUM_PARAMS-1:0][31:0] param_word;
  logic [RUE_WORDS-1:0][31:0]  rue_word;

  always_comb begin
    params.ack_count            = param_word[0][7:0];
    params.ack_timeout_ns       = param_word[1][23:0];
    params.reorder_window_ns    = param_word[2][23:0];
    params.rto_min_ns           = param_word[3][23:0];
    params.probe_min_ns         = param_word[4][23:0];
    params.retx_limit           = param_word[5][RETX_W-1:0];
    params.lost_nack_timeout_ns = param_word[6][23:0];
    params.reclaim_timeout_ns   = param_word[7];
    params.desc_req_reserve     = param_word[8][POOL_W:0];
    params.itt_push_reserve     = param_word[9][POOL_W:0];
    params.ttt_order_reserve    = param_word[10][POOL_W:0];
    rue_params                  = isz_rue_pkg::rue_param_t'(rue_word);
  end

  // Address ranges and the register map, shared by reads and writes
  function automatic logic in_param_range(logic [15:0] addr);
    return (addr >= A_PARAM_BASE) && (addr < A_PARAM_BASE + 16'(4 * NUM_PARAMS));
  endfunction

  function automatic logic in_rue_range(logic [15:0] addr);
    return (addr >= A_RUE_BASE) && (addr < A_RUE_END);
  endfunction

  function automatic logic in_counter_range(logic [15:0] addr);
    return (addr >= A_COUNTER_BASE) && (addr < A_COUNTER_BASE + 16'(4 * NUM_COUNTERS));
  endfunction

  function automatic logic in_map(logic [15:0] addr);
    if (in_param_range(addr) || in_rue_range(addr) || in_counter_range(addr)) return 1'b1;
    case ({addr[15:2], 2'b00})
      A_ID, A_VERSION, A_CONFIG, A_STATUS, A_CONTROL, A_CMD_PEER, A_CMD_FLAGS, A_CMD_CWND,
      A_CMD_FABRIC, A_CMD_ENDPOINT, A_COMMAND, A_RES_CTL, A_RES_NEXT_PSN, A_RES_NEXT_REQ_PSN,
      A_RES_PEER_RCV, A_RES_PEER_ACK, A_RES_PEER_REQ, A_RES_RCV_BASE, A_RES_ACK_BASE,
      A_RES_REQ_BASE, A_CMD_SEND_PSN, A_CMD_SEND_REQ_PSN, A_CMD_RECV_PSN, A_CMD_RECV_REQ_PSN,
      A_DESC_LEVEL, A_ITT_LEVEL, A_TTT_LEVEL, A_ERRQ_COUNT, A_ERRQ_CTRL,
      A_ERRQ_POP, A_ERRQ_DATA0, A_ERRQ_DATA1, A_ERRQ_DATA2, A_ERRQ_DATA3:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Decode writes
  logic       in_params;
  logic       in_rue;
  logic [7:0] param_sel;
  logic [7:0] rue_sel;
  logic       wr_command;
  logic       wr_known;

  assign in_params  = in_param_range(wr_addr);
  assign in_rue     = in_rue_range(wr_addr);
  assign param_sel  = 8'((wr_addr - A_PARAM_BASE) >> 2);
  assign rue_sel    = 8'((wr_addr - A_RUE_BASE) >> 2);
  assign wr_command = wr_valid && (wr_addr[15:2] == A_COMMAND[15:2]);

  assign wr_known = in_map(wr_addr);

  // Connection commands
  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_ACQUIRE,
    CMD_WAIT,
    CMD_WALK,
    CMD_RESPOND
  } cmd_state_e;

  cmd_state_e  cmd_state;
  opcode_e     cmd_opcode;
  conn_t       cmd_conn;
  logic        cmd_error;
  logic        cmd_refused;
  // The result registers show part of the context
  typedef struct packed {
    ctx_ctl_t ctl;
    psn_t     next_psn;
    psn_t     next_req_psn;
    psn_t     peer_rcv_base;
    psn_t     peer_ack_base;
    psn_t     peer_req_base;
    psn_t     rcv_base;
    psn_t     ack_base;
    psn_t     req_base;
  } result_t;

  result_t     result;
  result_t     result_next;
  logic        setup_done;
  ctx_t        new_ctx;
  seg_mask_t   new_mask;
  logic        refuse;
  logic        cmd_busy;
  logic [2:0]  write_opcode;
  logic [CONN_W-1:0] write_conn;
  logic        bad_command;

  assign write_opcode = wr_data[2:0];
  assign write_conn   = wr_data[16+:CONN_W];
  assign bad_command  = (write_opcode == 3'(OPC_NONE)) || (write_opcode > 3'(OPC_READ)) ||
                        (int'(wr_data[26:16]) >= CFG.conns);
  assign cmd_busy     = (cmd_state == CMD_ACQUIRE) || (cmd_state == CMD_WAIT) ||
                        (cmd_state == CMD_WALK);
  assign acq_valid    = (cmd_state == CMD_ACQUIRE);
  assign acq_conn     = cmd_conn;

  // Apply a command to the granted context. A release writes only the
  // segments of its mask, so the others are left at zero.
  always_comb begin
    new_ctx     = '0;
    new_ctx.ctl = gnt_ctx.ctl;
    new_ctx.cc  = gnt_ctx.cc;
    new_mask    = '0;
    refuse      = 1'b0;
    case (cmd_opcode)
      OPC_SETUP: begin
        refuse                = (gnt_ctx.ctl.state != CONN_IDLE);
        new_ctx               = '0;
        new_ctx.ctl.state     = CONN_ACTIVE;
        new_ctx.ctl.ordered   = cmd_ordered;
        new_ctx.ctl.peer_conn = cmd_peer;
        new_ctx.ctl.gen       = gnt_ctx.ctl.gen + 1'b1;
        new_ctx.cc.state      = isz_rue_pkg::cc_setup(
            cwnd_t'(cmd_cwnd), isz_rue_pkg::target_t'(cmd_fabric), isz_rue_pkg::target_t'(cmd_endpoint));

        // Start both windows at the staged PSNs
        new_ctx.snd.next_psn      = cmd_send_psn;
        new_ctx.peer.rcv_base     = cmd_send_psn;
        new_ctx.peer.ack_base     = cmd_send_psn;
        new_ctx.snd.next_req_psn  = cmd_send_req_psn;
        new_ctx.peer.req_base     = cmd_send_req_psn;
        new_ctx.rwin.rcv_base     = cmd_recv_psn;
        new_ctx.rwin.ack_base     = cmd_recv_psn;
        new_ctx.rwin.req_base     = cmd_recv_req_psn;
        new_mask                  = '1;
      end
      OPC_MODIFY: begin
        refuse           = (gnt_ctx.ctl.state != CONN_ACTIVE);
        new_ctx.cc.state = isz_rue_pkg::cc_retarget(
            gnt_ctx.cc.state, isz_rue_pkg::target_t'(cmd_fabric), isz_rue_pkg::target_t'(cmd_endpoint));
        new_mask         = seg_mask_t'(1) << SEG_CC;
      end
      OPC_TEARDOWN: begin
        refuse            = (gnt_ctx.ctl.state == CONN_IDLE) ||
                            (gnt_ctx.ctl.state == CONN_RECLAIMING);
        new_ctx.ctl.state = CONN_RECLAIMING;
        new_ctx.ctl.gen   = gnt_ctx.ctl.gen + 1'b1;
        new_mask          = seg_mask_t'(1) << SEG_CTL;
      end
      default: ;
    endcase
    if (refuse) new_mask = '0;
  end

  // Show the context as the command leaves it
  assign setup_done = (cmd_opcode == OPC_SETUP) && !refuse;

  always_comb begin
    result_next.ctl           = refuse || (cmd_opcode == OPC_READ) ? gnt_ctx.ctl : new_ctx.ctl;
    result_next.next_psn      = gnt_ctx.snd.next_psn;
    result_next.next_req_psn  = gnt_ctx.snd.next_req_psn;
    result_next.peer_rcv_base = gnt_ctx.peer.rcv_base;
    result_next.peer_ack_base = gnt_ctx.peer.ack_base;
    result_next.peer_req_base = gnt_ctx.peer.req_base;
    result_next.rcv_base      = gnt_ctx.rwin.rcv_base;
    result_next.ack_base      = gnt_ctx.rwin.ack_base;
    result_next.req_base      = gnt_ctx.rwin.req_base;
    if (setup_done) begin
      result_next.next_psn      = new_ctx.snd.next_psn;
      result_next.next_req_psn  = new_ctx.snd.next_req_psn;
      result_next.peer_rcv_base = new_ctx.peer.rcv_base;
      result_next.peer_ack_base = new_ctx.peer.ack_base;
      result_next.peer_req_base = new_ctx.peer.req_base;
      result_next.rcv_base      = new_ctx.rwin.rcv_base;
      result_next.ack_base      = new_ctx.rwin.ack_base;
      result_next.req_base      = new_ctx.rwin.req_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state   <= CMD_IDLE;
      cmd_opcode  <= OPC_NONE;
      cmd_conn    <= '0;
      cmd_error   <= 1'b0;
      cmd_refused <= 1'b0;
      result      <= '0;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (wr_command) begin
            cmd_opcode <= opcode_e'({1'b0, write_opcode});
            cmd_conn   <= write_conn;
            if (bad_command) begin
              cmd_refused <= 1'b1;
              cmd_error   <= 1'b1;
              cmd_state   <= CMD_RESPOND;
            end else begin
              cmd_refused <= 1'b0;
              cmd_state   <= CMD_ACQUIRE;
            end
          end
        end
        CMD_ACQUIRE: begin
          if (acq_ready) cmd_state <= CMD_WAIT;
        end
        CMD_WAIT: begin
          if (gnt_valid) begin
            cmd_refused <= refuse;
            cmd_error   <= refuse;
            result      <= result_next;
            cmd_state   <= (cmd_opcode == OPC_TEARDOWN) && !refuse ? CMD_WALK : CMD_RESPOND;
          end
        end
        // Hand the walk over, then finish with the connection in RECLAIMING
        CMD_WALK: begin
          if (teardown_ready) cmd_state <= CMD_RESPOND;
        end
        default: cmd_state <= CMD_IDLE;
      endcase
    end
  end

  assign rel_valid = (cmd_state == CMD_WAIT) && gnt_valid;
  assign rel_conn  = cmd_conn;
  assign rel_mask  = new_mask;
  assign rel_ctx   = new_ctx;

  assign teardown_valid = (cmd_state == CMD_WALK);
  assign teardown_conn  = cmd_conn;

  // Name each set-up as it is applied, so the scheduler can take the connection out of its calendar
  assign setup_valid = rel_valid && setup_done;
  assign setup_conn  = cmd_conn;
  assign setup_gen   = new_ctx.ctl.gen;

  assign wr_done  = wr_command ? (cmd_state == CMD_RESPOND) : wr_valid;
  assign wr_error = wr_command ? cmd_refused : !wr_known;

  // Error queue
  logic                            errq_pop;
  logic                            errq_head_valid;
  errq_entry_t                     errq_head;
  logic [$clog2(ERRQ_DEPTH+1)-1:0] errq_level;
  logic                            errq_overflow;

  logic        [NUM_ERRQ-1:0] errq_in_valid;
  errq_entry_t [NUM_ERRQ-1:0] errq_in;

  assign errq_pop = wr_valid && (wr_addr[15:2] == A_ERRQ_POP[15:2]);

  // Queue same-cycle entries as receive, transmit, loss, then transaction
  // The receive and transmit paths can post an entry in the cycle they release a connection and
  // the reclaim walk in the cycle it takes one, so this order keeps one connection's entries in
  // event order. The indices are those of the transport's sources.
  if (NUM_ERRQ == 4) begin : g_errq_order
    assign errq_in_valid = {errq_valid[2], errq_valid[1], errq_valid[3], errq_valid[0]};
    assign errq_in       = {errq[2], errq[1], errq[3], errq[0]};
  end else begin : g_errq_direct
    assign errq_in_valid = errq_valid;
    assign errq_in       = errq;
  end

  isz_errq #(
      .NUM_SRC(NUM_ERRQ),
      .DEPTH  (ERRQ_DEPTH)
  ) u_errq (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (errq_in_valid),
      .in_entry      (errq_in),
      .pop           (errq_pop),
      .clear_overflow(wr_valid && (wr_addr[15:2] == A_ERRQ_CTRL[15:2]) && wr_strb[0] && wr_data[1]),
      .head_valid    (errq_head_valid),
      .head          (errq_head),
      .level         (errq_level),
      .overflow      (errq_overflow)
  );

  assign irq = irq_enable && errq_head_valid;

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_peer         <= '0;
      cmd_ordered      <= 1'b0;
      cmd_cwnd         <= '0;
      cmd_fabric       <= '0;
      cmd_endpoint     <= '0;
      cmd_send_psn     <= '0;
      cmd_send_req_psn <= '0;
      cmd_recv_psn     <= '0;
      cmd_recv_req_psn <= '0;
      irq_enable       <= 1'b0;
      param_word       <= param_defaults();
      rue_word         <= (RUE_WORDS * 32)'(isz_rue_pkg::RUE_PARAM_DEFAULT);
    end else if (wr_valid) begin
      case ({wr_addr[15:2], 2'b00})
        A_CMD_PEER:     cmd_peer <= 16'(merge({16'b0, cmd_peer}, wr_data, wr_strb));
        A_CMD_FLAGS:    cmd_ordered <= wr_strb[0] ? wr_data[0] : cmd_ordered;
        A_CMD_CWND:     cmd_cwnd <= merge(cmd_cwnd, wr_data, wr_strb) & CWND_MASK;
        A_CMD_FABRIC:   cmd_fabric <= merge(cmd_fabric, wr_data, wr_strb) & TARGET_MASK;
        A_CMD_ENDPOINT: cmd_endpoint <= merge(cmd_endpoint, wr_data, wr_strb) & TARGET_MASK;
        A_CMD_SEND_PSN:     cmd_send_psn <= merge_psn(cmd_send_psn, wr_data, wr_strb);
        A_CMD_SEND_REQ_PSN: cmd_send_req_psn <= merge_psn(cmd_send_req_psn, wr_data, wr_strb);
        A_CMD_RECV_PSN:     cmd_recv_psn <= merge_psn(cmd_recv_psn, wr_data, wr_strb);
        A_CMD_RECV_REQ_PSN: cmd_recv_req_psn <= merge_psn(cmd_recv_req_psn, wr_data, wr_strb);
        A_ERRQ_CTRL:    irq_enable <= wr_strb[0] ? wr_data[0] : irq_enable;
        default: begin
          if (in_params) begin
            param_word[param_sel] <= merge(param_word[param_sel], wr_data, wr_strb) &
                                     param_mask(param_sel);
          end
          if (in_rue && (int'(rue_sel) < RUE_WORDS)) begin
            rue_word[rue_sel] <= merge(rue_word[rue_sel], wr_data, wr_strb) & rue_mask(rue_sel);
          end
        end
      endcase
    end
  end

  // Counters
  logic [NUM_COUNTERS-1:0][31:0] counter;
  logic                          counter_clear;

  assign counter_clear = wr_valid && (wr_addr[15:2] == A_CONTROL[15:2]) && wr_strb[0] && wr_data[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (counter_clear) counter[c] <= '0;
        else if (cnt[c]) counter[c] <= counter[c] + 1'b1;
      end
    end
  end

  // Register reads
  logic [7:0] read_param_sel;
  logic [7:0] read_rue_sel;
  logic [7:0] read_counter_sel;

  assign read_param_sel   = 8'((rd_addr - A_PARAM_BASE) >> 2);
  assign read_rue_sel     = 8'((rd_addr - A_RUE_BASE) >> 2);
  assign read_counter_sel = 8'((rd_addr - A_COUNTER_BASE) >> 2);
  assign rd_done          = rd_valid;
  assign rd_error         = !in_map(rd_addr);

  always_comb begin
    rd_data = '0;
    if (in_param_range(rd_addr)) begin
      rd_data = param_word[read_param_sel];
    end else if (in_rue_range(rd_addr)) begin
      if (int'(read_rue_sel) < RUE_WORDS) rd_data = rue_word[read_rue_sel];
    end else if (in_counter_range(rd_addr)) begin
      rd_data = counter[read_counter_sel];
    end else begin
      case ({rd_addr[15:2], 2'b00})
        A_ID:               rd_data = BLOCK_ID;
        A_VERSION:          rd_data = BLOCK_VERSION;
        A_CONFIG:           rd_data = {16'(POOL_DEPTH), 16'(CFG.conns)};
        A_STATUS:           rd_data = {31'b0, init_done};
        A_CONTROL:          rd_data = '0;
        A_CMD_PEER:         rd_data = {16'b0, cmd_peer};
        A_CMD_FLAGS:        rd_data = {31'b0, cmd_ordered};
        A_CMD_CWND:         rd_data = cmd_cwnd;
        A_CMD_FABRIC:       rd_data = cmd_fabric;
        A_CMD_ENDPOINT:     rd_data = cmd_endpoint;
        A_COMMAND: begin
          rd_data = {cmd_busy, cmd_error, 3'b0, 11'(cmd_conn), 13'b0, 3'(cmd_opcode)};
        end
        A_RES_CTL: begin
          rd_data = {result.ctl.peer_conn, result.ctl.gen, 3'b0, result.ctl.ordered, 2'b0,
                     result.ctl.state};
        end
        A_RES_NEXT_PSN:     rd_data = {8'b0, result.next_psn};
        A_RES_NEXT_REQ_PSN: rd_data = {8'b0, result.next_req_psn};
        A_RES_PEER_RCV:     rd_data = {8'b0, result.peer_rcv_base};
        A_RES_PEER_ACK:     rd_data = {8'b0, result.peer_ack_base};
        A_RES_PEER_REQ:     rd_data = {8'b0, result.peer_req_base};
        A_RES_RCV_BASE:     rd_data = {8'b0, result.rcv_base};
        A_RES_ACK_BASE:     rd_data = {8'b0, result.ack_base};
        A_RES_REQ_BASE:     rd_data = {8'b0, result.req_base};
        A_CMD_SEND_PSN:     rd_data = {8'b0, cmd_send_psn};
        A_CMD_SEND_REQ_PSN: rd_data = {8'b0, cmd_send_req_psn};
        A_CMD_RECV_PSN:     rd_data = {8'b0, cmd_recv_psn};
        A_CMD_RECV_REQ_PSN: rd_data = {8'b0, cmd_recv_req_psn};
        A_DESC_LEVEL:       rd_data = 32'(desc_level);
        A_ITT_LEVEL:        rd_data = 32'(itt_level);
        A_TTT_LEVEL:        rd_data = 32'(ttt_level);
        A_ERRQ_COUNT:       rd_data = 32'(errq_level);
        A_ERRQ_CTRL:        rd_data = {30'b0, errq_overflow, irq_enable};
        A_ERRQ_POP:         rd_data = '0;
        A_ERRQ_DATA0: begin
          if (errq_head_valid) rd_data = {5'b0, 11'(errq_head.conn), 12'b0, 4'(errq_head.code)};
        end
        A_ERRQ_DATA1: if (errq_head_valid) rd_data = {8'b0, errq_head.psn};
        A_ERRQ_DATA2: if (errq_head_valid) rd_data = {8'b0, errq_head.rsn};
        A_ERRQ_DATA3: if (errq_head_valid) rd_data = errq_head.stamp;
        default:            ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_release_after_grant : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rel_valid |-> gnt_valid && (gnt_conn == cmd_conn));
  a_grant_only_when_waiting : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    gnt_valid |-> cmd_state == CMD_WAIT);
  a_teardown_held : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    teardown_valid && !teardown_ready |=> teardown_valid && $stable(teardown_conn));
  a_no_access_in_init : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !init_done |-> !s_axil_awready && !s_axil_arready && !s_axil_wready);
`endif

endmodule
