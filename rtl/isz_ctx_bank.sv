// Context bank set

module isz_ctx_bank #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    localparam int BANKS = CFG.ctx_banks,
    localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int ROWS = CFG.conns / (CFG.ctx_slices * CFG.ctx_banks),
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             init_valid,
    input logic [ROW_W-1:0] init_row,

    input logic                            writeback_valid,
    input logic               [BANK_W-1:0] writeback_bank,
    input logic               [ ROW_W-1:0] writeback_row,
    input isz_pkg::seg_mask_t              writeback_mask,
    input isz_pkg::ctx_t                   writeback_data,

    input  logic                                  fill_valid,
    input  logic          [BANK_W-1:0]            fill_bank,
    input  logic          [ ROW_W-1:0]            fill_row,
    output isz_pkg::ctx_t                         fill_data
);

  logic          [BANKS-1:0] fill_select;
  isz_pkg::ctx_t [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic writeback_here;
    logic fill_here;
    logic [ROW_W-1:0] addr;

    assign writeback_here = writeback_valid && writeback_bank == BANK_W'(b);
    assign fill_here = fill_valid && fill_bank == BANK_W'(b);

    // Mark the bank whose data is out, and keep the mark until the next fill read, because
    // the slice may write a fill over several cycles while the bank holds its output
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) fill_select[b] <= 1'b0;
      else if (fill_valid) fill_select[b] <= fill_here;
    end

    // Select the bank address
    always_comb begin
      addr = fill_row;
      if (writeback_here) addr = writeback_row;
      if (init_valid) addr = init_row;
    end

    for (genvar s = 0; s < isz_pkg::NUM_SEGS; s++) begin : g_segment
      localparam int LSB = isz_pkg::seg_lsb(s);
      localparam int WIDTH = isz_pkg::seg_width(s);

      logic             en;
      logic             we;
      logic [WIDTH-1:0] wdata;

      assign en    = init_valid || (writeback_here && writeback_mask[s]) || fill_here;
      assign we    = init_valid || writeback_here;
      assign wdata = writeback_data[LSB+:WIDTH];

      isz_ram_sp #(
          .DEPTH         (ROWS),
          .WIDTH         (WIDTH),
          .MACRO_MIN_BITS(0)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[b][LSB+:WIDTH])
      );
    end
  end

  // Select the read bank with its one-hot mark
  always_comb begin
    fill_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      fill_data = fill_data | isz_pkg::ctx_t'(bank_rdata[b] & {isz_pkg::CTX_W{fill_select[b]}});
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback_valid && fill_valid |-> writeback_bank != fill_bank);

  a_one_fill_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(fill_select));

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      init_valid |-> !writeback_valid && !fill_valid);
`endif

endmodule
