// Layout build at 256 connections

module isz_transport_c256 (
    input  logic                 clk,
    input  logic                 rst_n,
    input  isz_pkg::time_t       now_ns,
    input  logic                 req_valid,
    output logic                 req_ready,
    input  isz_pkg::ulp_req_t    req,
    input  logic                 rsp_valid,
    output logic                 rsp_ready,
    input  isz_pkg::ulp_rsp_t    rsp,
    output logic                 dlv_valid,
    input  logic                 dlv_ready,
    output isz_pkg::ulp_dlv_t    dlv,
    output logic                 cpl_valid,
    input  logic                 cpl_ready,
    output isz_pkg::ulp_cpl_t    cpl,
    output logic                 pull_credit,
    input  logic                 rx_tvalid,
    output logic                 rx_tready,
    input  logic          [255:0] rx_tdata,
    input  logic                 rx_tlast,
    input  logic          [ 63:0] rx_tuser,
    output logic                 tx_tvalid,
    input  logic                 tx_tready,
    output logic          [255:0] tx_tdata,
    output logic                 tx_tlast,
    output logic          [ 63:0] tx_tuser,
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic          [ 15:0] s_axil_awaddr,
    input  logic          [  2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic          [ 31:0] s_axil_wdata,
    input  logic          [  3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic          [  1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic          [ 15:0] s_axil_araddr,
    input  logic          [  2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic          [ 31:0] s_axil_rdata,
    output logic          [  1:0] s_axil_rresp,
    output logic                 irq
);

  isz_transport #(
      .CFG(isz_pkg::CFG_C256)
  ) u_transport (
      .*
  );

endmodule
