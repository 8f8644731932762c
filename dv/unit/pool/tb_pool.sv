// Entry pool testbench top

module tb_pool #(
    parameter  int DEPTH    = 16,
    parameter  int NGROUP   = 3,
    parameter  int GROUP0_W = 5,
    parameter  int GROUP1_W = 7,
    parameter  int GROUP2_W = 4,
    localparam int NPORT    = 3,
    localparam int NFREE    = 2,
    localparam int IDX_W    = isz_pkg::POOL_W,
    localparam int ENTRY_W  = GROUP0_W + GROUP1_W + (NGROUP > 2 ? GROUP2_W : 0)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          init_done,
    output logic                          alloc_valid,
    input  logic                          alloc_ready,
    output logic [IDX_W-1:0]              alloc_idx,
    input  logic [NFREE-1:0]              free_valid,
    output logic [NFREE-1:0]              free_ready,
    input  logic [NFREE-1:0][  IDX_W-1:0] free_idx,
    output logic [  IDX_W:0]              level,
    input  logic [NPORT-1:0]              req_valid,
    output logic [NPORT-1:0]              req_ready,
    input  logic [NPORT-1:0]              req_write,
    input  logic [NPORT-1:0][  IDX_W-1:0] req_idx,
    input  logic [NPORT-1:0][ NGROUP-1:0] req_mask,
    input  logic [NPORT-1:0][ENTRY_W-1:0] req_wdata,
    output logic [NPORT-1:0]              rsp_valid,
    output logic [NPORT-1:0][ENTRY_W-1:0] rsp_rdata
);

  localparam int GROUP_W[isz_pkg::POOL_GROUPS_MAX] = '{
      GROUP0_W,
      GROUP1_W,
      NGROUP > 2 ? GROUP2_W : 0,
      0,
      0,
      0,
      0,
      0
  };

  // Three groups in a packed struct, lowest group at the least significant end
  if (NGROUP > 2) begin : g_struct
    typedef struct packed {
      logic [GROUP2_W-1:0] high;
      logic [GROUP1_W-1:0] middle;
      logic [GROUP0_W-1:0] low;
    } entry_t;

    entry_t [NPORT-1:0] wdata;
    entry_t [NPORT-1:0] rdata;

    assign wdata     = req_wdata;
    assign rsp_rdata = rdata;

    isz_pool #(
        .T      (entry_t),
        .DEPTH  (DEPTH),
        .NGROUP (NGROUP),
        .GROUP_W(GROUP_W),
        .NPORT  (NPORT),
        .NFREE  (NFREE)
    ) u_pool (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_done  (init_done),
        .alloc_valid(alloc_valid),
        .alloc_ready(alloc_ready),
        .alloc_idx  (alloc_idx),
        .free_valid (free_valid),
        .free_ready (free_ready),
        .free_idx   (free_idx),
        .level      (level),
        .req_valid  (req_valid),
        .req_ready  (req_ready),
        .req_write  (req_write),
        .req_idx    (req_idx),
        .req_mask   (req_mask),
        .req_wdata  (wdata),
        .rsp_valid  (rsp_valid),
        .rsp_rdata  (rdata)
    );
  end else begin : g_vector
    // Fewer groups in a plain vector
    isz_pool #(
        .T      (logic [ENTRY_W-1:0]),
        .DEPTH  (DEPTH),
        .NGROUP (NGROUP),
        .GROUP_W(GROUP_W),
        .NPORT  (NPORT),
        .NFREE  (NFREE)
    ) u_pool (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_done  (init_done),
        .alloc_valid(alloc_valid),
        .alloc_ready(alloc_ready),
        .alloc_idx  (alloc_idx),
        .free_valid (free_valid),
        .free_ready (free_ready),
        .free_idx   (free_idx),
        .level      (level),
        .req_valid  (req_valid),
        .req_ready  (req_ready),
        .req_write  (req_write),
        .req_idx    (req_idx),
        .req_mask   (req_mask),
        .req_wdata  (req_wdata),
        .rsp_valid  (rsp_valid),
        .rsp_rdata  (rsp_rdata)
    );
  end

endmodule
