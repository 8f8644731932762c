// One-read one-write RAM

module isz_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    parameter  int MACRO_MIN_BITS = 4096,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef ISZ_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Macro shapes, with the placed area in um^2 including a 2 um halo
  localparam int SHAPES = 3;
  localparam int SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int SHAPE_AREA[SHAPES] = '{465, 396, 210};

  // Pack several narrow words into one macro word, written through the bit mask
  function automatic int lanes(int macro_width);
    int count = 1;
    for (int i = 0; i < 6; i++) begin
      if (2 * count * WIDTH <= macro_width) count = 2 * count;
    end
    return count;
  endfunction

  function automatic int tile_rows(int macro_depth, int macro_width);
    int words = (DEPTH + lanes(macro_width) - 1) / lanes(macro_width);
    return (words + macro_depth - 1) / macro_depth;
  endfunction

  function automatic int tile_columns(int macro_width);
    return (lanes(macro_width) * WIDTH + macro_width - 1) / macro_width;
  endfunction

  function automatic int tile_count(int macro_depth, int macro_width);
    return tile_rows(macro_depth, macro_width) * tile_columns(macro_width);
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
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end

  end else begin : g_macros
    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int LANES = lanes(MACRO_WIDTH);
    localparam int LANE_W = $clog2(LANES);
    localparam int LANE_SELECT_W = LANES > 1 ? LANE_W : 1;
    localparam int ROWS = tile_rows(MACRO_DEPTH, MACRO_WIDTH);
    localparam int COLUMNS = tile_columns(MACRO_WIDTH);
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_ADDR_W = LANE_W + MACRO_ADDR_W + ROW_W;
    localparam int WIDE_DATA_W = COLUMNS * MACRO_WIDTH;

    logic [  WIDE_ADDR_W-1:0] raddr_wide;
    logic [  WIDE_ADDR_W-1:0] waddr_wide;
    logic [ MACRO_ADDR_W-1:0] read_macro_addr;
    logic [ MACRO_ADDR_W-1:0] write_macro_addr;
    logic [        ROW_W-1:0] read_row;
    logic [        ROW_W-1:0] write_row;
    logic [LANE_SELECT_W-1:0] read_lane;
    logic [LANE_SELECT_W-1:0] write_lane;
    logic [        ROW_W-1:0] data_row;
    logic [LANE_SELECT_W-1:0] data_lane;
    logic [  WIDE_DATA_W-1:0] wdata_wide;
    logic [  WIDE_DATA_W-1:0] wmask_wide;
    logic [  WIDE_DATA_W-1:0] row_rdata        [ROWS];
    logic [  WIDE_DATA_W-1:0] selected_rdata;

    // Split addresses into row, macro word and lane
    assign raddr_wide       = WIDE_ADDR_W'(raddr);
    assign waddr_wide       = WIDE_ADDR_W'(waddr);
    assign read_macro_addr  = MACRO_ADDR_W'(raddr_wide >> LANE_W);
    assign write_macro_addr = MACRO_ADDR_W'(waddr_wide >> LANE_W);
    assign read_row         = ROW_W'(raddr_wide >> (LANE_W + MACRO_ADDR_W));
    assign write_row        = ROW_W'(waddr_wide >> (LANE_W + MACRO_ADDR_W));
    assign read_lane        = LANE_SELECT_W'(raddr_wide) & LANE_SELECT_W'(LANES - 1);
    assign write_lane       = LANE_SELECT_W'(waddr_wide) & LANE_SELECT_W'(LANES - 1);

    // Replicate write data into every lane and mask all but one
    always_comb begin
      wdata_wide = '0;
      wmask_wide = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wdata_wide[lane*WIDTH+:WIDTH] = wdata;
        wmask_wide[lane*WIDTH+:WIDTH] = {WIDTH{write_lane == LANE_SELECT_W'(lane)}};
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        data_row  <= read_row;
        data_lane <= read_lane;
      end
    end

    assign selected_rdata = row_rdata[data_row];
    assign rdata = selected_rdata[data_lane*WIDTH+:WIDTH];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;

      assign read_select  = re && read_row == ROW_W'(r);
      assign write_select = we && write_row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_wmask;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_wmask = wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_macro_addr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (write_macro_addr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_macro_addr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (write_macro_addr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_macro_addr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (write_macro_addr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_read_addr_in_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);

  a_write_addr_in_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);
`endif

endmodule
