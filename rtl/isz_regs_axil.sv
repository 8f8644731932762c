// AXI4-Lite register access

module isz_regs_axil (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    // Bus
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    // Register side: one write and one read at a time
    output logic        wr_valid,
    output logic [15:0] wr_addr,
    output logic [31:0] wr_data,
    output logic [ 3:0] wr_strb,
    input  logic        wr_done,
    input  logic        wr_error,
    output logic        rd_valid,
    output logic [15:0] rd_addr,
    input  logic        rd_done,
    input  logic [31:0] rd_data,
    input  logic        rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Capture write address and data
  logic        aw_held;
  logic        w_held;
  logic        wr_busy;
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;

  assign s_axil_awready = enable && !aw_held && !wr_busy;
  assign s_axil_wready  = enable && !w_held && !wr_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      wr_busy       <= 1'b0;
      aw_addr_q     <= '0;
      w_data_q      <= '0;
      w_strb_q      <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held   <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held   <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (aw_held && w_held && !wr_busy) begin
        wr_busy <= 1'b1;
      end
      if (wr_valid && wr_done) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= wr_error ? RESP_SLVERR : RESP_OKAY;
        aw_held       <= 1'b0;
        w_held        <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
        wr_busy       <= 1'b0;
      end
    end
  end

  assign wr_valid = wr_busy && aw_held && w_held && !s_axil_bvalid;
  assign wr_addr  = aw_addr_q;
  assign wr_data  = w_data_q;
  assign wr_strb  = w_strb_q;

  // Read channel
  logic        rd_busy;
  logic [15:0] ar_addr_q;

  assign s_axil_arready = enable && !rd_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy       <= 1'b0;
      ar_addr_q     <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        rd_busy   <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end
      if (rd_valid && rd_done) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= rd_data;
        s_axil_rresp  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
        rd_busy       <= 1'b0;
      end
    end
  end

  assign rd_valid = rd_busy && !s_axil_rvalid;
  assign rd_addr  = ar_addr_q;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_b_stable : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_stable : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_no_accept_disabled : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !enable |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
`endif

endmodule
