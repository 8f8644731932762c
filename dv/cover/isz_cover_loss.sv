// Loss recovery cover points

module isz_cover_loss (
    input logic          clk,
    input logic          rst_n,
    input logic          lost,
    input logic          req_window,
    input isz_pkg::psn_t psn,
    input isz_pkg::psn_t rcv_base,
    input isz_pkg::psn_t req_base
);

  import isz_pkg::*;

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Find the lost PSN in a window whose last PSN lies past the wrap
  psn_t base;
  psn_t last;
  psn_t offset;
  logic across;

  assign base   = req_window ? req_base : rcv_base;
  assign last   = base + psn_t'(req_window ? REQ_WIN - 1 : DATA_WIN - 1);
  assign offset = psn - base;
  assign across = last < base && offset < psn_t'(req_window ? REQ_WIN : DATA_WIN);

  cover_loss_across_wrap : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    lost && across);

endmodule
