// ITT pool at 256 connections

module isz_itt_pool_c256 (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    output logic                                                        init_done,
    output logic                                                        alloc_valid,
    input  logic                                                        alloc_ready,
    output isz_pkg::pidx_t                                              alloc_idx,
    input  logic           [              0:0]                          free_valid,
    output logic           [              0:0]                          free_ready,
    input  isz_pkg::pidx_t [              0:0]                          free_idx,
    output logic           [isz_pkg::POOL_W:0]                          level,
    input  logic           [              5:0]                          req_valid,
    output logic           [              5:0]                          req_ready,
    input  logic           [              5:0]                          req_write,
    input  isz_pkg::pidx_t [              5:0]                          req_idx,
    input  logic           [              5:0][isz_pkg::ITT_GROUPS-1:0] req_mask,
    input  isz_pkg::itt_t  [              5:0]                          req_wdata,
    output logic           [              5:0]                          rsp_valid,
    output isz_pkg::itt_t  [              5:0]                          rsp_rdata
);

  isz_pool #(
      .T      (isz_pkg::itt_t),
      .DEPTH  (isz_pkg::pool_entries(isz_pkg::CFG_C256)),
      .NGROUP (isz_pkg::ITT_GROUPS),
      .GROUP_W(isz_pkg::ITT_GW),
      .NPORT  (6),
      .NFREE  (1)
  ) u_pool (
      .*
  );

endmodule
