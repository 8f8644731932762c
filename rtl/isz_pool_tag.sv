// Allocation tags

module isz_pool_tag #(
    parameter int DEPTH = 8192
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              init_done,
    input  logic                              pool_valid,
    output logic                              pool_ready,
    input  isz_pkg::pidx_t                    pool_idx,
    input  logic           [isz_pkg::POOL_W:0] pool_level,
    output logic                              alloc_valid,
    input  logic                              alloc_ready,
    output isz_pkg::pidx_t                    alloc_idx,
    output isz_pkg::atag_t                    alloc_tag,
    output logic           [isz_pkg::POOL_W:0] level
);

  import isz_pkg::*;

  localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int HOLD_DEPTH = 3;
  localparam int HOLD_LEVEL_W = $clog2(HOLD_DEPTH + 1);

  typedef struct packed {
    pidx_t idx;
    atag_t tag;
  } grant_t;

  // Step every tag once after reset. The tags are not cleared, because an answer held
  // across the reset must not match the next allocation of its entry.
  logic [  ADDR_W:0] sweep_addr;
  logic              sweeping;
  logic              sweep_write;
  logic [ADDR_W-1:0] sweep_write_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr       <= '0;
      sweep_write      <= 1'b0;
      sweep_write_addr <= '0;
    end else begin
      if (sweeping) sweep_addr <= sweep_addr + 1'b1;
      sweep_write      <= sweeping;
      sweep_write_addr <= sweep_addr[ADDR_W-1:0];
    end
  end

  assign sweeping  = sweep_addr < (ADDR_W + 1)'(DEPTH);
  assign init_done = !sweeping && !sweep_write;

  // Take the next free entry while the hold buffer has an unclaimed slot
  logic                    take;
  logic                    read_returned;
  pidx_t                   read_idx;
  atag_t                   read_tag;
  logic                    hold_ready;
  logic [HOLD_LEVEL_W-1:0] hold_level;
  logic [HOLD_LEVEL_W-1:0] hold_claimed;
  grant_t                  hold_in;
  grant_t                  hold_out;
  logic                    alloc;

  assign hold_claimed = hold_level + HOLD_LEVEL_W'(read_returned);
  assign pool_ready   = init_done && hold_claimed < HOLD_LEVEL_W'(HOLD_DEPTH);
  assign take         = pool_valid && pool_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_returned <= 1'b0;
    else read_returned <= take;
  end

  always_ff @(posedge clk) begin
    if (take) read_idx <= pool_idx;
  end

  // Step the entry's tag on each of its allocations
  assign alloc = alloc_valid && alloc_ready;

  isz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ATAG_W)
  ) u_ram (
      .clk  (clk),
      .re   (sweeping || take),
      .raddr(sweeping ? sweep_addr[ADDR_W-1:0] : ADDR_W'(pool_idx)),
      .rdata(read_tag),
      .we   (sweep_write || alloc),
      .waddr(sweep_write ? sweep_write_addr : ADDR_W'(alloc_idx)),
      .wdata(sweep_write ? read_tag + 1'b1 : alloc_tag + 1'b1)
  );

  // Hold the tagged entries ready for use
  assign hold_in.idx = read_idx;
  assign hold_in.tag = read_tag;

  isz_fifo #(
      .T    (grant_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_returned),
      .s_ready(hold_ready),
      .s_data (hold_in),
      .m_valid(alloc_valid),
      .m_ready(alloc_ready),
      .m_data (hold_out),
      .level  (hold_level)
  );

  assign alloc_idx = hold_out.idx;
  assign alloc_tag = hold_out.tag;

  // Count the held entries as free
  assign level = pool_level + (POOL_W + 1)'(read_returned) + (POOL_W + 1)'(hold_level);

`ifndef SYNTHESIS
  a_hold_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_returned |-> hold_ready);

  a_no_take_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !take && !alloc_valid);

  a_idx_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> 32'(pool_idx) < DEPTH);

`endif

endmodule
