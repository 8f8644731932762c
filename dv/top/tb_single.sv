// One transport

module tb_single #(
    parameter bit FULL_SIZE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic time_load,
    input logic [63:0] time_load_ns,
    input logic u_req_valid,
    output logic u_req_ready,
    input isz_pkg::ulp_req_t u_req,
    input logic u_rsp_valid,
    output logic u_rsp_ready,
    input isz_pkg::ulp_rsp_t u_rsp,
    output logic u_dlv_valid,
    input logic u_dlv_ready,
    output isz_pkg::ulp_dlv_t u_dlv,
    output logic u_cpl_valid,
    input logic u_cpl_ready,
    output isz_pkg::ulp_cpl_t u_cpl,
    output logic u_pull_credit,
    input logic u_rx_tvalid,
    output logic u_rx_tready,
    input logic [255:0] u_rx_tdata,
    input logic u_rx_tlast,
    input logic [63:0] u_rx_tuser,
    output logic u_tx_tvalid,
    input logic u_tx_tready,
    output logic [255:0] u_tx_tdata,
    output logic u_tx_tlast,
    output logic [63:0] u_tx_tuser,
    input logic u_s_axil_awvalid,
    output logic u_s_axil_awready,
    input logic [15:0] u_s_axil_awaddr,
    input logic [2:0] u_s_axil_awprot,
    input logic u_s_axil_wvalid,
    output logic u_s_axil_wready,
    input logic [31:0] u_s_axil_wdata,
    input logic [3:0] u_s_axil_wstrb,
    output logic u_s_axil_bvalid,
    input logic u_s_axil_bready,
    output logic [1:0] u_s_axil_bresp,
    input logic u_s_axil_arvalid,
    output logic u_s_axil_arready,
    input logic [15:0] u_s_axil_araddr,
    input logic [2:0] u_s_axil_arprot,
    output logic u_s_axil_rvalid,
    input logic u_s_axil_rready,
    output logic [31:0] u_s_axil_rdata,
    output logic [1:0] u_s_axil_rresp,
    output logic u_irq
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

  // Handshake flags
  // The testbench reads these through VPI, so nothing in the design uses them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] u_handshakes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign u_handshakes = {
    u_pull_credit,
    u_irq,
    u_req_ready,
    u_rsp_ready,
    u_rx_tready,
    u_dlv_valid,
    u_cpl_valid,
    u_tx_tvalid
  };

  // Transport
  isz_transport #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .now_ns(now_ns),
      .req_valid(u_req_valid),
      .req_ready(u_req_ready),
      .req(u_req),
      .rsp_valid(u_rsp_valid),
      .rsp_ready(u_rsp_ready),
      .rsp(u_rsp),
      .dlv_valid(u_dlv_valid),
      .dlv_ready(u_dlv_ready),
      .dlv(u_dlv),
      .cpl_valid(u_cpl_valid),
      .cpl_ready(u_cpl_ready),
      .cpl(u_cpl),
      .pull_credit(u_pull_credit),
      .rx_tvalid(u_rx_tvalid),
      .rx_tready(u_rx_tready),
      .rx_tdata(u_rx_tdata),
      .rx_tlast(u_rx_tlast),
      .rx_tuser(u_rx_tuser),
      .tx_tvalid(u_tx_tvalid),
      .tx_tready(u_tx_tready),
      .tx_tdata(u_tx_tdata),
      .tx_tlast(u_tx_tlast),
      .tx_tuser(u_tx_tuser),
      .s_axil_awvalid(u_s_axil_awvalid),
      .s_axil_awready(u_s_axil_awready),
      .s_axil_awaddr(u_s_axil_awaddr),
      .s_axil_awprot(u_s_axil_awprot),
      .s_axil_wvalid(u_s_axil_wvalid),
      .s_axil_wready(u_s_axil_wready),
      .s_axil_wdata(u_s_axil_wdata),
      .s_axil_wstrb(u_s_axil_wstrb),
      .s_axil_bvalid(u_s_axil_bvalid),
      .s_axil_bready(u_s_axil_bready),
      .s_axil_bresp(u_s_axil_bresp),
      .s_axil_arvalid(u_s_axil_arvalid),
      .s_axil_arready(u_s_axil_arready),
      .s_axil_araddr(u_s_axil_araddr),
      .s_axil_arprot(u_s_axil_arprot),
      .s_axil_rvalid(u_s_axil_rvalid),
      .s_axil_rready(u_s_axil_rready),
      .s_axil_rdata(u_s_axil_rdata),
      .s_axil_rresp(u_s_axil_rresp),
      .irq(u_irq)
  );

endmodule
