// Single-port RAM

module isz_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    parameter  int MACRO_MIN_BITS = 4096,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef ISZ_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Macro shapes, with the placed area in um^2 including a 2 um halo
  localparam int SHAPES = 5;
  localparam int SHAPE_DEPTH[SHAPES] = '{256, 64, 2048, 256, 128};
  localparam int SHAPE_WIDTH[SHAPES] = '{256, 256, 39, 32, 64};
  localparam int SHAPE_AREA[SHAPES] = '{3278, 1892, 4151, 569, 530};

  function automatic int tile_count(int macro_depth, int macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  // Pick the shape with the least placed area
  function automatic int best_shape();
    int best = 0;
    int best_area = tile_count(SHAPE_DEPTH[0], SHAPE_WIDTH[0]) * SHAPE_AREA[0];
    for (int shape = 1; shape < SHAPES; shape++) begin
      int area = tile_count(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]) * SHAPE_AREA[shape];
      if (area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) rdata <= mem[addr];
    end

  end else begin : g_macros
    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int WIDE_DATA_W = COLUMNS * MACRO_WIDTH;

    logic [ WIDE_ADDR_W-1:0] addr_wide;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row;
    logic [ WIDE_DATA_W-1:0] wdata_wide;
    logic [ WIDE_DATA_W-1:0] row_rdata  [ROWS];

    // Split the address into row and macro word
    assign addr_wide  = WIDE_ADDR_W'(addr);
    assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];
    assign row        = addr_wide[MACRO_ADDR_W+:ROW_W];
    assign wdata_wide = WIDE_DATA_W'(wdata);

    always_ff @(posedge clk) begin
      if (en && !we) read_row <= row;
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = en && row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (select),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (select),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (select),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (select),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (select),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);
`endif

endmodule
