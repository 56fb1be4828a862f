module gw_nlu_recip
  import gw_nlu_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [SUM_W-1:0] sum,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [NORM_W-1:0] norm,
    output logic [RECIP_W-1:0] recip
);

  // radix-4 restoring division of 2^48 by the mantissa, two quotient bits per stage
  localparam int DIGIT_W = 2;
  localparam int STEPS = RECIP_W / DIGIT_W;
  localparam int STAGES = 2 + STEPS;
  localparam int PARTIAL_W = MANT_W + DIGIT_W;
  localparam int DIFF_W = PARTIAL_W + 1;
  localparam int NORM_BIT = EXP_FRAC + 1;
  localparam int SPAN_W = SUM_W - NORM_MIN;
  localparam logic [MANT_W-1:0] REM_START = MANT_W'(1) << (RECIP_SHIFT - RECIP_W);

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [NORM_W-1:0] norm;
  } side_t;

  typedef struct packed {
    logic [MANT_W-1:0] mant;
    logic [PARTIAL_W-1:0] triple;
    logic [MANT_W-1:0] rem;
    logic [RECIP_W-1:0] quotient;
  } div_t;

  logic [STAGES:1] valid;
  side_t [STAGES:1] side;

  logic [NORM_W-1:0] norm_in;
  logic [SPAN_W-1:0] span;
  logic [MANT_W-1:0] mant;
  div_t div[STEPS+1];

  // valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  // normalization: e = max(bitlen(S), 37) - 24
  always_comb begin
    norm_in = NORM_W'(NORM_MIN);
    for (int b = NORM_BIT; b < SUM_W; b++) begin
      if (sum[b]) begin
        norm_in = NORM_W'(b + 1 - MANT_W);
      end
    end
  end

  assign span = sum[SUM_W-1:NORM_MIN];

  always_ff @(posedge clk) begin
    side[1] <= '{tag: in_tag, norm: norm_in};
    mant <= MANT_W'(span >> (norm_in - NORM_W'(NORM_MIN)));
    for (int s = 2; s <= STAGES; s++) begin
      side[s] <= side[s-1];
    end
  end

  // divisor multiples
  always_ff @(posedge clk) begin
    div[0].mant <= mant;
    div[0].triple <= PARTIAL_W'(mant) + (PARTIAL_W'(mant) << 1);
    div[0].rem <= REM_START;
    div[0].quotient <= '0;
  end

  // quotient digits
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic [PARTIAL_W-1:0] partial;
    logic [DIFF_W-1:0] diff1;
    logic [DIFF_W-1:0] diff2;
    logic [DIFF_W-1:0] diff3;

    assign partial = {div[s].rem, {DIGIT_W{1'b0}}};
    assign diff1   = DIFF_W'(partial) - DIFF_W'(div[s].mant);
    assign diff2   = DIFF_W'(partial) - (DIFF_W'(div[s].mant) << 1);
    assign diff3   = DIFF_W'(partial) - DIFF_W'(div[s].triple);

    always_ff @(posedge clk) begin
      div[s+1].mant   <= div[s].mant;
      div[s+1].triple <= div[s].triple;
      if (!diff3[DIFF_W-1]) begin
        div[s+1].rem <= MANT_W'(diff3);
        div[s+1].quotient <= {div[s].quotient[RECIP_W-DIGIT_W-1:0], 2'd3};
      end else if (!diff2[DIFF_W-1]) begin
        div[s+1].rem <= MANT_W'(diff2);
        div[s+1].quotient <= {div[s].quotient[RECIP_W-DIGIT_W-1:0], 2'd2};
      end else if (!diff1[DIFF_W-1]) begin
        div[s+1].rem <= MANT_W'(diff1);
        div[s+1].quotient <= {div[s].quotient[RECIP_W-DIGIT_W-1:0], 2'd1};
      end else begin
        div[s+1].rem <= MANT_W'(partial);
        div[s+1].quotient <= {div[s].quotient[RECIP_W-DIGIT_W-1:0], 2'd0};
      end
    end
  end

  assign out_valid = valid[STAGES];
  assign out_tag   = side[STAGES].tag;
  assign norm      = side[STAGES].norm;
  assign recip     = div[STEPS].quotient;

endmodule
