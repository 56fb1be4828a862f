module gw_nlu_ratio
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [EXP_W-1:0] num,
    input logic num_neg,
    input logic [NORM_W-1:0] norm,
    input logic [RECIP_W-1:0] recip,
    input logic [Q_W-1:0] q,
    input logic [OUT_W-1:0] zy,
    input logic out16,

    output logic out_valid,
    output logic [OUT_W-1:0] code,
    output logic sat
);

  localparam int HALF_W = (RATIO_A_W + 1) / 2;
  localparam int PART_W = 2 * HALF_W;
  localparam int PRODUCT_FULL_W = RATIO_A_W + RECIP_W;
  localparam int ROUND_W = Q_MAX + 2;
  localparam int VALUE_W = ROUND_W + 2;
  localparam int ROUND_SHIFT_MIN = RATIO_SHIFT - 1 - Q_MAX;
  localparam int OUT8_W = 8;

  typedef struct packed {
    logic neg;
    logic [Q_W-1:0] q;
    logic [OUT_W-1:0] zy;
    logic out16;
  } side_t;

  logic [RATIO_STAGES:1] valid;
  side_t [RATIO_STAGES-1:1] side;

  logic [NORM_W-1:0] num_shift;
  logic [RATIO_A_W-1:0] scaled;
  logic [RECIP_W-1:0] recip_q;

  logic [PART_W-1:0] part_low;
  logic [PART_W-1:0] part_cross_a;
  logic [PART_W-1:0] part_cross_b;
  logic [PART_W-1:0] part_high;

  logic [PRODUCT_FULL_W-1:0] product;

  logic [ROUND_W:0] window;
  logic [ROUND_W-1:0] rounded;

  logic signed [VALUE_W-1:0] value;
  logic fits8;
  logic fits16;

  // valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[RATIO_STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side[1] <= '{neg: num_neg, q: q, zy: zy, out16: out16};
    for (int s = 2; s < RATIO_STAGES; s++) begin
      side[s] <= side[s-1];
    end
  end

  // numerator scaling
  assign num_shift = norm - NORM_W'(RATIO_GUARD);

  always_ff @(posedge clk) begin
    scaled  <= RATIO_A_W'(num >> num_shift);
    recip_q <= recip;
  end

  // partial products of the halves
  always_ff @(posedge clk) begin
    part_low     <= PART_W'(scaled[HALF_W-1:0]) * PART_W'(recip_q[HALF_W-1:0]);
    part_cross_a <= PART_W'(scaled[RATIO_A_W-1:HALF_W]) * PART_W'(recip_q[HALF_W-1:0]);
    part_cross_b <= PART_W'(scaled[HALF_W-1:0]) * PART_W'(recip_q[RECIP_W-1:HALF_W]);
    part_high    <= PART_W'(scaled[RATIO_A_W-1:HALF_W]) * PART_W'(recip_q[RECIP_W-1:HALF_W]);
  end

  // product
  always_ff @(posedge clk) begin
    product <= PRODUCT_FULL_W'(part_low) + (PRODUCT_FULL_W'(part_cross_a) << HALF_W)
        + (PRODUCT_FULL_W'(part_cross_b) << HALF_W) + (PRODUCT_FULL_W'(part_high) << PART_W);
  end

  // round half up at bit 50 - q
  assign window = (ROUND_W + 1)'(product >> (ROUND_SHIFT_MIN + Q_MAX - int'(side[3].q)));

  always_ff @(posedge clk) begin
    rounded <= ROUND_W'((window + 1'b1) >> 1);
  end

  // sign, zero point and clamp
  always_comb begin
    if (side[4].neg) begin
      value = VALUE_W'($signed(side[4].zy)) - VALUE_W'(rounded);
    end else begin
      value = VALUE_W'($signed(side[4].zy)) + VALUE_W'(rounded);
    end
    fits8  = &value[VALUE_W-1:OUT8_W-1] || !(|value[VALUE_W-1:OUT8_W-1]);
    fits16 = &value[VALUE_W-1:OUT_W-1] || !(|value[VALUE_W-1:OUT_W-1]);
  end

  always_ff @(posedge clk) begin
    if (side[4].out16) begin
      sat <= !fits16;
      if (fits16) begin
        code <= OUT_W'(value);
      end else if (value[VALUE_W-1]) begin
        code <= {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        code <= {1'b0, {(OUT_W - 1) {1'b1}}};
      end
    end else begin
      sat <= !fits8;
      if (fits8) begin
        code <= OUT_W'(value);
      end else if (value[VALUE_W-1]) begin
        code <= {{(OUT_W - OUT8_W + 1) {1'b1}}, {(OUT8_W - 1) {1'b0}}};
      end else begin
        code <= {{(OUT_W - OUT8_W + 1) {1'b0}}, {(OUT8_W - 1) {1'b1}}};
      end
    end
  end

  assign out_valid = valid[RATIO_STAGES];

endmodule
