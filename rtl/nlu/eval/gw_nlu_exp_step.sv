module gw_nlu_exp_step
  import gw_nlu_pkg::*;
(
    input logic clk,

    input logic [CHAIN_W-1:0] product_in,
    input logic [CHAIN_W-1:0] factor,

    output logic [CHAIN_W-1:0] product_out
);

  localparam int DIGIT_W = 11;
  localparam int DIGITS = (CHAIN_W + DIGIT_W - 1) / DIGIT_W;
  localparam int PARTIAL_W = CHAIN_W + DIGIT_W;
  localparam int PAIR_W = PARTIAL_W + DIGIT_W;
  localparam int FULL_W = 2 * CHAIN_W;
  localparam logic [FULL_W-1:0] HALF = FULL_W'(1) << (CHAIN_FRAC - 1);

  logic [DIGITS*DIGIT_W-1:0] factor_wide;
  logic [DIGITS-1:0][PARTIAL_W-1:0] partial;
  logic [PAIR_W-1:0] pair_low;
  logic [PAIR_W-1:0] pair_high;
  logic [FULL_W-1:0] total;

  assign factor_wide = (DIGITS * DIGIT_W)'(factor);

  // partial products of the factor's digits
  always_ff @(posedge clk) begin
    for (int d = 0; d < DIGITS; d++) begin
      partial[d] <= PARTIAL_W'(product_in) * PARTIAL_W'(factor_wide[d*DIGIT_W+:DIGIT_W]);
    end
  end

  // digit pairs
  always_ff @(posedge clk) begin
    pair_low  <= PAIR_W'(partial[0]) + (PAIR_W'(partial[1]) << DIGIT_W);
    pair_high <= PAIR_W'(partial[2]) + (PAIR_W'(partial[3]) << DIGIT_W);
  end

  // sum, rounded half up to units of 2^-40
  assign total = FULL_W'(pair_low) + (FULL_W'(pair_high) << (2 * DIGIT_W)) + HALF;

  always_ff @(posedge clk) begin
    product_out <= CHAIN_W'(total >> CHAIN_FRAC);
  end

endmodule
