// Context cache line data

module isz_ctx_line_ram #(
    parameter  int LINES  = 16,
    localparam int LINE_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    input logic                       fill_valid,
    input logic          [LINE_W-1:0] fill_line,
    input isz_pkg::ctx_t              fill_data,

    input logic                            release_valid,
    input logic               [LINE_W-1:0] release_line,
    input isz_pkg::seg_mask_t              release_mask,
    input isz_pkg::ctx_t                   release_data,

    input  logic                            grant_valid,
    input  logic               [LINE_W-1:0] grant_line,
    input  isz_pkg::seg_mask_t              grant_dirty,
    input  logic                            grant_fill,
    output isz_pkg::ctx_t                   grant_data,

    input  logic                            writeback_valid,
    input  logic               [LINE_W-1:0] writeback_line,
    input  isz_pkg::seg_mask_t              writeback_mask,
    output isz_pkg::ctx_t                   writeback_data
);

  // Fills write only the clean copy and releases only the dirty copy, so the two never compete
  // for a write port. The slice reads each segment from the copy its dirty bit names, and never
  // asks for one dirty segment for both a grant and a write-back in the same cycle. A grant
  // straight from a fill takes the bank data instead.
  logic               [isz_pkg::CTX_W-1:0] grant_bits;
  logic               [isz_pkg::CTX_W-1:0] writeback_bits;
  isz_pkg::seg_mask_t                      grant_from_dirty;
  isz_pkg::seg_mask_t                      grant_from_clean;
  logic                                    grant_from_fill;

  // Register the source of each segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_from_dirty <= '0;
      grant_from_clean <= '0;
      grant_from_fill  <= 1'b0;
    end else begin
      grant_from_dirty <= grant_valid ? grant_dirty : '0;
      grant_from_clean <= grant_valid ? ~grant_dirty : '0;
      grant_from_fill  <= grant_fill;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
`endif

  for (genvar s = 0; s < isz_pkg::NUM_SEGS; s++) begin : g_segment
    localparam int LSB = isz_pkg::seg_lsb(s);
    localparam int WIDTH = isz_pkg::seg_width(s);

    logic              clean_re;
    logic              dirty_re;
    logic [LINE_W-1:0] dirty_raddr;
    logic              dirty_we;
    logic [ WIDTH-1:0] clean_rdata;
    logic [ WIDTH-1:0] dirty_rdata;

    assign clean_re    = grant_valid && !grant_dirty[s];
    assign dirty_re    = (grant_valid && grant_dirty[s]) || (writeback_valid && writeback_mask[s]);
    assign dirty_raddr = (grant_valid && grant_dirty[s]) ? grant_line : writeback_line;
    assign dirty_we    = release_valid && release_mask[s];

    isz_ram_1r1w #(
        .DEPTH         (LINES),
        .WIDTH         (WIDTH),
        .MACRO_MIN_BITS(0)
    ) u_clean (
        .clk  (clk),
        .re   (clean_re),
        .raddr(grant_line),
        .rdata(clean_rdata),
        .we   (fill_valid),
        .waddr(fill_line),
        .wdata(fill_data[LSB+:WIDTH])
    );

    isz_ram_1r1w #(
        .DEPTH         (LINES),
        .WIDTH         (WIDTH),
        .MACRO_MIN_BITS(0)
    ) u_dirty (
        .clk  (clk),
        .re   (dirty_re),
        .raddr(dirty_raddr),
        .rdata(dirty_rdata),
        .we   (dirty_we),
        .waddr(release_line),
        .wdata(release_data[LSB+:WIDTH])
    );

    assign grant_bits[LSB+:WIDTH] = ({WIDTH{grant_from_dirty[s]}} & dirty_rdata)
        | ({WIDTH{grant_from_clean[s]}} & clean_rdata)
        | ({WIDTH{grant_from_fill}} & fill_data[LSB+:WIDTH]);
    assign writeback_bits[LSB+:WIDTH] = dirty_rdata;

`ifndef SYNTHESIS
    a_dirty_read_shared :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(grant_valid && grant_dirty[s] && writeback_valid && writeback_mask[s]));

    a_dirty_read_during_write :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        dirty_re && dirty_we |-> dirty_raddr != release_line);
`endif
  end

  assign grant_data     = isz_pkg::ctx_t'(grant_bits);
  assign writeback_data = isz_pkg::ctx_t'(writeback_bits);

`ifndef SYNTHESIS
  a_one_grant_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(grant_valid && grant_fill));

  a_clean_read_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_valid && fill_valid |-> grant_line != fill_line);
`endif

endmodule
