// Skid buffer testbench top

module tb_skid (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_valid,
    output logic        s_ready,
    input  logic [15:0] s_data,
    output logic        m_valid,
    input  logic        m_ready,
    output logic [15:0] m_data
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } item_t;

  item_t out;

  assign m_data = out;

  isz_skid #(
      .T(item_t)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out)
  );

endmodule
