// Pipelined reciprocal divider

module isz_rue_div #(
    parameter int SCALE = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        valid,
    input  logic [23:0] numerator,
    input  logic [23:0] denominator,
    output logic [23:0] quotient
);

  localparam logic [23:0] QUOTIENT_MAX = '1;

  typedef logic [5:0] shift_t;
  typedef logic signed [7:0] exponent_t;

  function automatic shift_t leading_zeros(logic [23:0] value);
    shift_t count;
    count = 6'd24;
    for (int i = 0; i < 24; i++) begin
      if (value[i]) count = shift_t'(23 - i);
    end
    return count;
  endfunction

  // Stage 1: normalize both operands
  logic      [23:0] norm_numerator;
  logic      [15:0] norm_denominator;
  exponent_t        shift1;
  logic             zero1;
  logic             overflow1;

  always_ff @(posedge clk) begin
    shift_t numerator_zeros;
    shift_t denominator_zeros;
    numerator_zeros   = leading_zeros(numerator);
    denominator_zeros = leading_zeros(denominator);
    norm_numerator <= numerator << numerator_zeros;
    norm_denominator <= 16'((denominator << denominator_zeros) >> 8);
    shift1 <= exponent_t'(numerator_zeros) - exponent_t'(denominator_zeros) +
        exponent_t'(31 - SCALE);
    zero1 <= numerator == '0;
    overflow1 <= denominator == '0;
  end

  // Stage 2: look up the seed
  logic      [15:0] seed;
  logic      [15:0] seed2;
  logic      [23:0] numerator2;
  logic      [15:0] denominator2;
  exponent_t        shift2;
  logic             zero2;
  logic             overflow2;

  isz_rue_recip_rom u_rom (
      .index(norm_denominator[14:3]),
      .seed (seed)
  );

  always_ff @(posedge clk) begin
    seed2        <= seed;
    numerator2   <= norm_numerator;
    denominator2 <= norm_denominator;
    shift2       <= shift1;
    zero2        <= zero1;
    overflow2    <= overflow1;
  end

  // Stage 3: seed error and the first quotient, in partial products
  logic      [31:0] seed_product3;
  logic      [31:0] high_product3;
  logic      [23:0] low_product3;
  exponent_t        shift3;
  logic             zero3;
  logic             overflow3;

  always_ff @(posedge clk) begin
    seed_product3 <= denominator2 * seed2;
    high_product3 <= numerator2[23:8] * seed2;
    low_product3  <= numerator2[7:0] * seed2;
    shift3        <= shift2;
    zero3         <= zero2;
    overflow3     <= overflow2;
  end

  // Stage 4: sum the quotient and take the seed error in units of 2^-27
  logic        [31:0] quotient4;
  logic signed [15:0] error4;
  exponent_t          shift4;
  logic               zero4;
  logic               overflow4;
  logic        [31:0] seed_error;

  // The product is within 2^18 of 2^31, so flipping bit 31 gives the signed error.
  assign seed_error = seed_product3 ^ 32'h8000_0000;

  always_ff @(posedge clk) begin
    quotient4 <= high_product3 + 32'(low_product3 >> 8);
    error4    <= 16'(seed_error >> 4);
    shift4    <= shift3;
    zero4     <= zero3;
    overflow4 <= overflow3;
  end

  // Stage 5: Newton correction term
  logic        [31:0] quotient5;
  logic signed [32:0] correction5;
  exponent_t          shift5;
  logic               zero5;
  logic               overflow5;

  always_ff @(posedge clk) begin
    correction5 <= $signed({1'b0, quotient4[31:16]}) * error4;
    quotient5   <= quotient4;
    shift5      <= shift4;
    zero5       <= zero4;
    overflow5   <= overflow4;
  end

  // Stage 6: apply the correction
  logic      [32:0] quotient6;
  exponent_t        shift6;
  logic             zero6;
  logic             overflow6;

  always_ff @(posedge clk) begin
    quotient6 <= {1'b0, quotient5} - 33'(correction5 >>> 11);
    shift6    <= shift5;
    zero6     <= zero5;
    overflow6 <= overflow5;
  end

  // Stage 7: scale, round half up and saturate
  always_ff @(posedge clk) begin
    logic [32:0] halves;
    logic [33:0] rounded;
    halves  = shift6 < 7 ? '0 : shift6 > 33 ? '0 : quotient6 >> (shift6 - 1);
    rounded = (34'(halves) + 34'd1) >> 1;
    if (zero6) quotient <= '0;
    else if (overflow6 || shift6 < 7 || rounded > 34'(QUOTIENT_MAX)) quotient <= QUOTIENT_MAX;
    else quotient <= rounded[23:0];
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [3:1] valid_stages;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_stages <= '0;
    else valid_stages <= {valid_stages[2:1], valid};
  end

  a_seed_error_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_stages[3] && !overflow3 |->
      seed_error[31:19] == '0 || seed_error[31:19] == '1);
`endif

endmodule
