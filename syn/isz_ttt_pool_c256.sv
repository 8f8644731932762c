// TTT pool and its allocation tags at 256 connections

module isz_ttt_pool_c256 (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    output logic                                                        init_done,
    output logic                                                        alloc_valid,
    input  logic                                                        alloc_ready,
    output isz_pkg::pidx_t                                              alloc_idx,
    output isz_pkg::atag_t                                              alloc_tag,
    input  logic           [              2:0]                          free_valid,
    output logic           [              2:0]                          free_ready,
    input  isz_pkg::pidx_t [              2:0]                          free_idx,
    output logic           [isz_pkg::POOL_W:0]                          level,
    input  logic           [              3:0]                          req_valid,
    output logic           [              3:0]                          req_ready,
    input  logic           [              3:0]                          req_write,
    input  isz_pkg::pidx_t [              3:0]                          req_idx,
    input  logic           [              3:0][isz_pkg::TTT_GROUPS-1:0] req_mask,
    input  isz_pkg::ttt_t  [              3:0]                          req_wdata,
    output logic           [              3:0]                          rsp_valid,
    output isz_pkg::ttt_t  [              3:0]                          rsp_rdata
);

  localparam int DEPTH = isz_pkg::pool_entries(isz_pkg::CFG_C256);

  logic                               pool_init_done;
  logic                               tag_init_done;
  logic                               pool_valid;
  logic                               pool_ready;
  isz_pkg::pidx_t                     pool_idx;
  logic           [isz_pkg::POOL_W:0] pool_level;

  isz_pool #(
      .T      (isz_pkg::ttt_t),
      .DEPTH  (DEPTH),
      .NGROUP (isz_pkg::TTT_GROUPS),
      .GROUP_W(isz_pkg::TTT_GW),
      .NPORT  (4),
      .NFREE  (3)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (pool_init_done),
      .alloc_valid(pool_valid),
      .alloc_ready(pool_ready),
      .alloc_idx  (pool_idx),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_idx   (free_idx),
      .level      (pool_level),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_write  (req_write),
      .req_idx    (req_idx),
      .req_mask   (req_mask),
      .req_wdata  (req_wdata),
      .rsp_valid  (rsp_valid),
      .rsp_rdata  (rsp_rdata)
  );

  // Tag each allocation with the entry's own generation
  isz_pool_tag #(
      .DEPTH(DEPTH)
  ) u_tag (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (tag_init_done),
      .pool_valid (pool_valid),
      .pool_ready (pool_ready),
      .pool_idx   (pool_idx),
      .pool_level (pool_level),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_idx  (alloc_idx),
      .alloc_tag  (alloc_tag),
      .level      (level)
  );

  assign init_done = pool_init_done && tag_init_done;

endmodule
