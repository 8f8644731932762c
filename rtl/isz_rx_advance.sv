// Window base advance

module isz_rx_advance #(
    parameter int WIDTH = 128
) (
    input  isz_pkg::psn_t             base,
    input  logic          [WIDTH-1:0] bitmap,
    output isz_pkg::psn_t             new_base,
    output logic          [WIDTH-1:0] new_bitmap
);

  localparam int COUNT_W = $clog2(WIDTH + 1);

  logic [COUNT_W-1:0] count;

  // Count the received PSNs at the bottom of the window
  always_comb begin
    count = COUNT_W'(WIDTH);
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (!bitmap[i]) count = COUNT_W'(i);
    end
  end

  assign new_base   = base + isz_pkg::psn_t'(count);
  assign new_bitmap = bitmap >> count;

endmodule
