// Context cache line data

module isz_ctx_line_ram #(
    parameter  int LINES  = 16,
    parameter isz_pkg::seg_mask_t [isz_pkg::NUM_CTX_PORTS-1:0] VIEWS = '1,
    localparam int PORTS  = isz_pkg::NUM_CTX_PORTS,
    localparam int SEGS   = isz_pkg::NUM_SEGS,
    localparam int LINE_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    input logic                       fill_valid,
    input logic          [LINE_W-1:0] fill_line,
    input isz_pkg::ctx_t              fill_data,

    input logic          [ SEGS-1:0]             release_enable,
    input logic          [ SEGS-1:0][LINE_W-1:0] release_line,
    input logic          [ SEGS-1:0][ PORTS-1:0] release_port,
    input isz_pkg::ctx_t [PORTS-1:0]             release_data,

    input  logic                            grant_valid,
    input  logic               [LINE_W-1:0] grant_line,
    input  isz_pkg::seg_mask_t              grant_view,
    input  isz_pkg::seg_mask_t              grant_dirty,
    output isz_pkg::ctx_t                   grant_data,

    input  logic                            writeback_valid,
    input  logic               [LINE_W-1:0] writeback_line,
    input  isz_pkg::seg_mask_t              writeback_mask,
    output isz_pkg::ctx_t                   writeback_data
);

  // Fills write only the clean copy and releases only the dirty copy, so the two never compete
  // for a write port. The slice reads each segment from the copy its dirty bit names, and never
  // asks for one dirty segment for both a grant and a write-back in the same cycle.
  logic               [isz_pkg::CTX_W-1:0] grant_bits;
  logic               [isz_pkg::CTX_W-1:0] writeback_bits;
  isz_pkg::seg_mask_t                      grant_from_dirty;
  isz_pkg::seg_mask_t                      grant_from_clean;

  // Register the copy each granted segment comes from, as two masks so that the select is a
  // single and-or gate a bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_from_dirty <= '0;
      grant_from_clean <= '0;
    end else if (grant_valid) begin
      grant_from_dirty <= grant_dirty;
      grant_from_clean <= ~grant_dirty;
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
`endif

  for (genvar s = 0; s < SEGS; s++) begin : g_segment
    localparam int LSB = isz_pkg::seg_lsb(s);
    localparam int WIDTH = isz_pkg::seg_width(s);

    logic              clean_re;
    logic              dirty_re;
    logic              grant_dirty_re;
    logic [LINE_W-1:0] dirty_raddr;
    logic [ WIDTH-1:0] dirty_wdata;
    logic [ WIDTH-1:0] clean_rdata;
    logic [ WIDTH-1:0] dirty_rdata;

    assign clean_re       = grant_valid && grant_view[s] && !grant_dirty[s];
    assign grant_dirty_re = grant_valid && grant_view[s] && grant_dirty[s];
    assign dirty_re       = grant_dirty_re || (writeback_valid && writeback_mask[s]);
    assign dirty_raddr    = grant_dirty_re ? grant_line : writeback_line;

    // Select the releasing port
    always_comb begin
      dirty_wdata = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (VIEWS[p][s]) begin
          dirty_wdata = dirty_wdata | ({WIDTH{release_port[s][p]}} & release_data[p][LSB+:WIDTH]);
        end
      end
    end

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
        .we   (release_enable[s]),
        .waddr(release_line[s]),
        .wdata(dirty_wdata)
    );

    assign grant_bits[LSB+:WIDTH] = ({WIDTH{grant_from_dirty[s]}} & dirty_rdata)
        | ({WIDTH{grant_from_clean[s]}} & clean_rdata);
    assign writeback_bits[LSB+:WIDTH] = dirty_rdata;

`ifndef SYNTHESIS
    a_dirty_read_shared :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(grant_dirty_re && writeback_valid && writeback_mask[s]));

    a_dirty_read_during_write :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        dirty_re && release_enable[s] |-> dirty_raddr != release_line[s]);

    a_one_release_source :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(release_port[s]));

    a_release_source_only_with_write :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !release_enable[s] |-> release_port[s] == '0);
`endif
  end

  assign grant_data     = isz_pkg::ctx_t'(grant_bits);
  assign writeback_data = isz_pkg::ctx_t'(writeback_bits);

`ifndef SYNTHESIS
  a_clean_read_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant_valid && fill_valid |-> grant_line != fill_line);

`endif

endmodule
