// Two transports back to back

module tb_pair #(
    parameter bit FULL_SIZE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic a_hold_reset,
    input logic b_hold_reset,
    input logic time_load,
    input logic [63:0] time_load_ns,
    input logic a_req_valid,
    output logic a_req_ready,
    input isz_pkg::ulp_req_t a_req,
    input logic a_rsp_valid,
    output logic a_rsp_ready,
    input isz_pkg::ulp_rsp_t a_rsp,
    output logic a_dlv_valid,
    input logic a_dlv_ready,
    output isz_pkg::ulp_dlv_t a_dlv,
    output logic a_cpl_valid,
    input logic a_cpl_ready,
    output isz_pkg::ulp_cpl_t a_cpl,
    output logic a_pull_credit,
    input logic a_rx_tvalid,
    output logic a_rx_tready,
    input logic [255:0] a_rx_tdata,
    input logic a_rx_tlast,
    input logic [63:0] a_rx_tuser,
    output logic a_tx_tvalid,
    input logic a_tx_tready,
    output logic [255:0] a_tx_tdata,
    output logic a_tx_tlast,
    output logic [63:0] a_tx_tuser,
    input logic a_s_axil_awvalid,
    output logic a_s_axil_awready,
    input logic [15:0] a_s_axil_awaddr,
    input logic [2:0] a_s_axil_awprot,
    input logic a_s_axil_wvalid,
    output logic a_s_axil_wready,
    input logic [31:0] a_s_axil_wdata,
    input logic [3:0] a_s_axil_wstrb,
    output logic a_s_axil_bvalid,
    input logic a_s_axil_bready,
    output logic [1:0] a_s_axil_bresp,
    input logic a_s_axil_arvalid,
    output logic a_s_axil_arready,
    input logic [15:0] a_s_axil_araddr,
    input logic [2:0] a_s_axil_arprot,
    output logic a_s_axil_rvalid,
    input logic a_s_axil_rready,
    output logic [31:0] a_s_axil_rdata,
    output logic [1:0] a_s_axil_rresp,
    output logic a_irq,
    input logic b_req_valid,
    output logic b_req_ready,
    input isz_pkg::ulp_req_t b_req,
    input logic b_rsp_valid,
    output logic b_rsp_ready,
    input isz_pkg::ulp_rsp_t b_rsp,
    output logic b_dlv_valid,
    input logic b_dlv_ready,
    output isz_pkg::ulp_dlv_t b_dlv,
    output logic b_cpl_valid,
    input logic b_cpl_ready,
    output isz_pkg::ulp_cpl_t b_cpl,
    output logic b_pull_credit,
    input logic b_rx_tvalid,
    output logic b_rx_tready,
    input logic [255:0] b_rx_tdata,
    input logic b_rx_tlast,
    input logic [63:0] b_rx_tuser,
    output logic b_tx_tvalid,
    input logic b_tx_tready,
    output logic [255:0] b_tx_tdata,
    output logic b_tx_tlast,
    output logic [63:0] b_tx_tuser,
    input logic b_s_axil_awvalid,
    output logic b_s_axil_awready,
    input logic [15:0] b_s_axil_awaddr,
    input logic [2:0] b_s_axil_awprot,
    input logic b_s_axil_wvalid,
    output logic b_s_axil_wready,
    input logic [31:0] b_s_axil_wdata,
    input logic [3:0] b_s_axil_wstrb,
    output logic b_s_axil_bvalid,
    input logic b_s_axil_bready,
    output logic [1:0] b_s_axil_bresp,
    input logic b_s_axil_arvalid,
    output logic b_s_axil_arready,
    input logic [15:0] b_s_axil_araddr,
    input logic [2:0] b_s_axil_arprot,
    output logic b_s_axil_rvalid,
    input logic b_s_axil_rready,
    output logic [31:0] b_s_axil_rdata,
    output logic [1:0] b_s_axil_rresp,
    output logic b_irq
);

  localparam isz_pkg::cfg_t CFG = FULL_SIZE ? isz_pkg::CFG_DEFAULT : isz_pkg::CFG_C256;

  // NIC time
  // The count is kept in half nanoseconds, so each 2.5 ns cycle adds 5. It has no reset,
  // because NIC time does not restart with the block. The testbench loads it once,
  // before it releases the reset.
  logic [64:0] half_ns;
  isz_pkg::time_t now_ns;

  always_ff @(posedge clk) begin
    if (time_load) half_ns <= {time_load_ns, 1'b0};
    else half_ns <= half_ns + 65'd5;
  end

  assign now_ns = half_ns[64:1];

  // Instance resets
  // An instance is in reset while rst_n is low or while the testbench holds its own reset.
  // The holds act only after the first rise of rst_n, so both instance resets start as
  // rst_n does and see its first falling edge, whatever random values the holds start with.
  logic holds_armed;
  logic a_rst_n;
  logic b_rst_n;

  initial holds_armed = 1'b0;

  always @(posedge rst_n) holds_armed = 1'b1;

  assign a_rst_n = rst_n & ~(a_hold_reset & holds_armed);
  assign b_rst_n = rst_n & ~(b_hold_reset & holds_armed);

  // Handshake flags
  // The testbench reads these through VPI, so nothing in the design uses them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] a_handshakes;
  logic [7:0] b_handshakes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_handshakes = {
    a_pull_credit,
    a_irq,
    a_req_ready,
    a_rsp_ready,
    a_rx_tready,
    a_dlv_valid,
    a_cpl_valid,
    a_tx_tvalid
  };

  assign b_handshakes = {
    b_pull_credit,
    b_irq,
    b_req_ready,
    b_rsp_ready,
    b_rx_tready,
    b_dlv_valid,
    b_cpl_valid,
    b_tx_tvalid
  };

  // Instance A
  isz_transport #(
      .CFG(CFG)
  ) u_a (
      .clk(clk),
      .rst_n(a_rst_n),
      .now_ns(now_ns),
      .req_valid(a_req_valid),
      .req_ready(a_req_ready),
      .req(a_req),
      .rsp_valid(a_rsp_valid),
      .rsp_ready(a_rsp_ready),
      .rsp(a_rsp),
      .dlv_valid(a_dlv_valid),
      .dlv_ready(a_dlv_ready),
      .dlv(a_dlv),
      .cpl_valid(a_cpl_valid),
      .cpl_ready(a_cpl_ready),
      .cpl(a_cpl),
      .pull_credit(a_pull_credit),
      .rx_tvalid(a_rx_tvalid),
      .rx_tready(a_rx_tready),
      .rx_tdata(a_rx_tdata),
      .rx_tlast(a_rx_tlast),
      .rx_tuser(a_rx_tuser),
      .tx_tvalid(a_tx_tvalid),
      .tx_tready(a_tx_tready),
      .tx_tdata(a_tx_tdata),
      .tx_tlast(a_tx_tlast),
      .tx_tuser(a_tx_tuser),
      .s_axil_awvalid(a_s_axil_awvalid),
      .s_axil_awready(a_s_axil_awready),
      .s_axil_awaddr(a_s_axil_awaddr),
      .s_axil_awprot(a_s_axil_awprot),
      .s_axil_wvalid(a_s_axil_wvalid),
      .s_axil_wready(a_s_axil_wready),
      .s_axil_wdata(a_s_axil_wdata),
      .s_axil_wstrb(a_s_axil_wstrb),
      .s_axil_bvalid(a_s_axil_bvalid),
      .s_axil_bready(a_s_axil_bready),
      .s_axil_bresp(a_s_axil_bresp),
      .s_axil_arvalid(a_s_axil_arvalid),
      .s_axil_arready(a_s_axil_arready),
      .s_axil_araddr(a_s_axil_araddr),
      .s_axil_arprot(a_s_axil_arprot),
      .s_axil_rvalid(a_s_axil_rvalid),
      .s_axil_rready(a_s_axil_rready),
      .s_axil_rdata(a_s_axil_rdata),
      .s_axil_rresp(a_s_axil_rresp),
      .irq(a_irq)
  );

  // Instance B
  isz_transport #(
      .CFG(CFG)
  ) u_b (
      .clk(clk),
      .rst_n(b_rst_n),
      .now_ns(now_ns),
      .req_valid(b_req_valid),
      .req_ready(b_req_ready),
      .req(b_req),
      .rsp_valid(b_rsp_valid),
      .rsp_ready(b_rsp_ready),
      .rsp(b_rsp),
      .dlv_valid(b_dlv_valid),
      .dlv_ready(b_dlv_ready),
      .dlv(b_dlv),
      .cpl_valid(b_cpl_valid),
      .cpl_ready(b_cpl_ready),
      .cpl(b_cpl),
      .pull_credit(b_pull_credit),
      .rx_tvalid(b_rx_tvalid),
      .rx_tready(b_rx_tready),
      .rx_tdata(b_rx_tdata),
      .rx_tlast(b_rx_tlast),
      .rx_tuser(b_rx_tuser),
      .tx_tvalid(b_tx_tvalid),
      .tx_tready(b_tx_tready),
      .tx_tdata(b_tx_tdata),
      .tx_tlast(b_tx_tlast),
      .tx_tuser(b_tx_tuser),
      .s_axil_awvalid(b_s_axil_awvalid),
      .s_axil_awready(b_s_axil_awready),
      .s_axil_awaddr(b_s_axil_awaddr),
      .s_axil_awprot(b_s_axil_awprot),
      .s_axil_wvalid(b_s_axil_wvalid),
      .s_axil_wready(b_s_axil_wready),
      .s_axil_wdata(b_s_axil_wdata),
      .s_axil_wstrb(b_s_axil_wstrb),
      .s_axil_bvalid(b_s_axil_bvalid),
      .s_axil_bready(b_s_axil_bready),
      .s_axil_bresp(b_s_axil_bresp),
      .s_axil_arvalid(b_s_axil_arvalid),
      .s_axil_arready(b_s_axil_arready),
      .s_axil_araddr(b_s_axil_araddr),
      .s_axil_arprot(b_s_axil_arprot),
      .s_axil_rvalid(b_s_axil_rvalid),
      .s_axil_rready(b_s_axil_rready),
      .s_axil_rdata(b_s_axil_rdata),
      .s_axil_rresp(b_s_axil_rresp),
      .irq(b_irq)
  );

endmodule
