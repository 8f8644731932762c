// Common parts lint top

module tb_common_lint (
    input  logic         clk,
    input  logic         rst_n_async,
    output logic         rst_n,
    // FIFO and skid
    input  logic [ 15:0] fifo_s_data,
    input  logic [  2:0] fifo_s_valid,
    output logic [  2:0] fifo_s_ready,
    output logic [  2:0] fifo_m_valid,
    input  logic [  2:0] fifo_m_ready,
    output logic [ 15:0] fifo_m_data             [3],
    output logic [  0:0] fifo_one_level,
    output logic [  2:0] fifo_five_level,
    // RAMs
    input  logic         ram_en,
    input  logic         ram_we,
    input  logic [ 12:0] ram_addr,
    input  logic [  9:0] ram_waddr,
    input  logic [599:0] ram_wdata,
    output logic [  7:0] sp_small_rdata,
    output logic [ 69:0] sp_deep_rdata,
    output logic [ 99:0] sp_wide_rdata,
    output logic [511:0] sp_short_rdata,
    output logic [599:0] sp_broad_rdata,
    output logic [127:0] sp_large_rdata,
    output logic [  7:0] dual_small_rdata,
    output logic [ 12:0] dual_deep_rdata,
    output logic [ 99:0] dual_wide_rdata,
    output logic [127:0] dual_short_rdata,
    output logic [199:0] dual_tiny_rdata,
    // Free lists
    output logic [  1:0] freelist_init_done,
    output logic [  1:0] freelist_alloc_valid,
    input  logic [  1:0] freelist_alloc_ready,
    input  logic [  1:0] freelist_free_valid,
    input  logic [ 12:0] freelist_free_idx,
    output logic [  4:0] freelist_small_alloc_idx,
    output logic [  5:0] freelist_small_level,
    output logic [ 12:0] freelist_large_alloc_idx,
    output logic [ 13:0] freelist_large_level,
    // Arbiters
    input  logic [  4:0] arb_req,
    input  logic [  1:0] arb_advance,
    output logic [  4:0] arb_gnt,
    output logic [  0:0] arb_single_gnt
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } item_t;

  item_t fifo_out[3];

  for (genvar i = 0; i < 3; i++) begin : g_fifo_data
    assign fifo_m_data[i] = fifo_out[i];
  end

  isz_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_async),
      .rst_n_out(rst_n)
  );

  isz_fifo #(
      .T    (item_t),
      .DEPTH(1)
  ) u_fifo_one (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid[0]),
      .s_ready(fifo_s_ready[0]),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid[0]),
      .m_ready(fifo_m_ready[0]),
      .m_data (fifo_out[0]),
      .level  (fifo_one_level)
  );

  isz_fifo #(
      .T    (item_t),
      .DEPTH(5)
  ) u_fifo_five (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid[1]),
      .s_ready(fifo_s_ready[1]),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid[1]),
      .m_ready(fifo_m_ready[1]),
      .m_data (fifo_out[1]),
      .level  (fifo_five_level)
  );

  isz_skid #(
      .T(item_t)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid[2]),
      .s_ready(fifo_s_ready[2]),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid[2]),
      .m_ready(fifo_m_ready[2]),
      .m_data (fifo_out[2])
  );

  isz_ram_sp #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_sp_small (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[3:0]),
      .wdata(ram_wdata[7:0]),
      .rdata(sp_small_rdata)
  );

  isz_ram_sp #(
      .DEPTH(1000),
      .WIDTH(70)
  ) u_sp_deep (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[9:0]),
      .wdata(ram_wdata[69:0]),
      .rdata(sp_deep_rdata)
  );

  isz_ram_sp #(
      .DEPTH(100),
      .WIDTH(100)
  ) u_sp_wide (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[6:0]),
      .wdata(ram_wdata[99:0]),
      .rdata(sp_wide_rdata)
  );

  isz_ram_sp #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_sp_short (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[5:0]),
      .wdata(ram_wdata[511:0]),
      .rdata(sp_short_rdata)
  );

  isz_ram_sp #(
      .DEPTH(256),
      .WIDTH(600)
  ) u_sp_broad (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr[7:0]),
      .wdata(ram_wdata),
      .rdata(sp_broad_rdata)
  );

  isz_ram_sp #(
      .DEPTH(8192),
      .WIDTH(128)
  ) u_sp_large (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[127:0]),
      .rdata(sp_large_rdata)
  );

  isz_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_dual_small (
      .clk  (clk),
      .re   (ram_en),
      .raddr(ram_addr[3:0]),
      .rdata(dual_small_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[3:0]),
      .wdata(ram_wdata[7:0])
  );

  isz_ram_1r1w #(
      .DEPTH(1000),
      .WIDTH(13)
  ) u_dual_deep (
      .clk  (clk),
      .re   (ram_en),
      .raddr(ram_addr[9:0]),
      .rdata(dual_deep_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata[12:0])
  );

  isz_ram_1r1w #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_dual_wide (
      .clk  (clk),
      .re   (ram_en),
      .raddr(ram_addr[8:0]),
      .rdata(dual_wide_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[8:0]),
      .wdata(ram_wdata[99:0])
  );

  isz_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_dual_short (
      .clk  (clk),
      .re   (ram_en),
      .raddr(ram_addr[5:0]),
      .rdata(dual_short_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[5:0]),
      .wdata(ram_wdata[127:0])
  );

  isz_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_dual_tiny (
      .clk  (clk),
      .re   (ram_en),
      .raddr(ram_addr[4:0]),
      .rdata(dual_tiny_rdata),
      .we   (ram_we),
      .waddr(ram_waddr[4:0]),
      .wdata(ram_wdata[199:0])
  );

  isz_freelist #(
      .DEPTH(20),
      .IDX_W(5)
  ) u_freelist_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (freelist_init_done[0]),
      .alloc_valid(freelist_alloc_valid[0]),
      .alloc_ready(freelist_alloc_ready[0]),
      .alloc_idx  (freelist_small_alloc_idx),
      .free_valid (freelist_free_valid[0]),
      .free_idx   (freelist_free_idx[4:0]),
      .level      (freelist_small_level)
  );

  isz_freelist #(
      .DEPTH(1024),
      .IDX_W(13)
  ) u_freelist_large (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (freelist_init_done[1]),
      .alloc_valid(freelist_alloc_valid[1]),
      .alloc_ready(freelist_alloc_ready[1]),
      .alloc_idx  (freelist_large_alloc_idx),
      .free_valid (freelist_free_valid[1]),
      .free_idx   (freelist_free_idx),
      .level      (freelist_large_level)
  );

  isz_rr_arb #(
      .N(5)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .gnt    (arb_gnt),
      .advance(arb_advance[0])
  );

  isz_rr_arb #(
      .N(1)
  ) u_arb_single (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req[0]),
      .gnt    (arb_single_gnt),
      .advance(arb_advance[1])
  );

endmodule
