// FIFO testbench top

module tb_fifo #(
    parameter  int DEPTH   = 4,
    parameter  bit USE_RAM = 1'b0,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               s_valid,
    output logic               s_ready,
    input  logic [       15:0] s_data,
    output logic               m_valid,
    input  logic               m_ready,
    output logic [       15:0] m_data,
    output logic [LEVEL_W-1:0] level
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } item_t;

  item_t out;

  assign m_data = out;

  if (USE_RAM) begin : g_ram
    isz_fifo_ram #(
        .T    (item_t),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (out),
        .level  (level)
    );
  end else begin : g_flops
    isz_fifo #(
        .T    (item_t),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (out),
        .level  (level)
    );
  end

endmodule
