// Timer wheel RAMs of the update pipeline

module isz_timer_wheel_store #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    parameter type index_t = logic,
    parameter type link_t = logic,
    parameter type entry_t = logic,
    parameter type link_write_t = logic,
    parameter type mark_write_t = logic,
    parameter type entry_write_t = logic,
    parameter type prev_write_t = logic,
    parameter type head0_write_t = logic,
    parameter type head1_write_t = logic,
    localparam int L0_W = $clog2(CFG.wheel_l0_slots),
    localparam int L1_W = $clog2(CFG.wheel_l1_slots)
) (
    input  logic                    clk,
    input  logic                    read_enable,
    input  index_t                  read_index,
    input  logic                    head0_read,
    input  logic         [L0_W-1:0] head0_slot,
    input  logic                    head1_read,
    input  logic         [L1_W-1:0] head1_slot,
    input  entry_write_t            state_write,
    input  link_write_t             next_write,
    input  prev_write_t             prev_write,
    input  mark_write_t             mark_write,
    input  head0_write_t            head0_write,
    input  head1_write_t            head1_write,
    output entry_t                  state_rdata,
    output link_t                   next_rdata,
    output index_t                  prev_rdata,
    output logic                    mark_rdata,
    output link_t                   head0_rdata,
    output link_t                   head1_rdata
);

  localparam int TIMERS = isz_pkg::timer_count(CFG);
  localparam int L0_SLOTS = CFG.wheel_l0_slots;
  localparam int L1_SLOTS = CFG.wheel_l1_slots;

  // Arrays from 1,024 bits up go to macros, among them the level-1 heads and
  // the mark RAM at 256 connections, which would take about 6,800 cells in flops
  localparam int MACRO_MIN_BITS = 512;

  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         ($bits(entry_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_state_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(state_rdata),
      .we   (state_write.enable),
      .waddr(state_write.address),
      .wdata(state_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         ($bits(link_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_next_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(next_rdata),
      .we   (next_write.enable),
      .waddr(next_write.address),
      .wdata(next_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         ($bits(index_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_prev_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(prev_rdata),
      .we   (prev_write.enable),
      .waddr(prev_write.address),
      .wdata(prev_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (TIMERS),
      .WIDTH         (1),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_mark_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(mark_rdata),
      .we   (mark_write.enable),
      .waddr(mark_write.address),
      .wdata(mark_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (L0_SLOTS),
      .WIDTH         ($bits(link_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_head0_ram (
      .clk  (clk),
      .re   (head0_read),
      .raddr(head0_slot),
      .rdata(head0_rdata),
      .we   (head0_write.enable),
      .waddr(head0_write.address),
      .wdata(head0_write.data)
  );

  isz_ram_1r1w #(
      .DEPTH         (L1_SLOTS),
      .WIDTH         ($bits(link_t)),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_head1_ram (
      .clk  (clk),
      .re   (head1_read),
      .raddr(head1_slot),
      .rdata(head1_rdata),
      .we   (head1_write.enable),
      .waddr(head1_write.address),
      .wdata(head1_write.data)
  );

endmodule
