module gw_post_lane
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,

    // the slot records of this lane, stable while a beat of the slot is in flight
    input rec_t [PSLOTS-1:0] recs,

    input logic [  ACC_W-1:0] acc,
    input logic [PSLOT_W-1:0] pslot_in,
    input logic [PSLOT_W-1:0] pslot_terms,
    input logic [PSLOT_W-1:0] pslot_round,
    input logic [PSLOT_W-1:0] pslot_out,

    output logic [ACT_W-1:0] y,
    output logic sat
);

  localparam logic signed [VALUE_W-1:0] INT8_MAX = VALUE_W'(127);
  localparam logic signed [VALUE_W-1:0] INT8_MIN = -VALUE_W'(128);

  logic [BIAS_W-1:0] bias;
  scale_t [SCALE_TERMS-1:0] scale;
  logic [SHIFT_W-1:0] shift;
  logic [ACT_W-1:0] zy;
  logic [ACT_W-1:0] clamp_lo;
  logic [ACT_W-1:0] clamp_hi;

  logic signed [SUM_W-1:0] biased;
  logic signed [SUM_W-1:0] negated;
  logic signed [REQ_W-1:0] term[SCALE_TERMS];
  logic signed [REQ_W-1:0] pair_low;
  logic signed [REQ_W-1:0] pair_high;
  logic signed [REQ_W-1:0] product;

  logic signed [WINDOW_W-1:0] shifted;
  logic [REQ_W-1:0] half_mask;
  logic [REQ_W-1:0] sticky_mask;
  logic fits;
  logic round_up;
  logic signed [WINDOW_W-1:0] window;
  logic window_fits;
  logic window_round;
  logic window_negative;

  logic signed [VALUE_W-1:0] value;
  logic signed [VALUE_W-1:0] lower;
  logic signed [VALUE_W-1:0] upper;
  logic signed [VALUE_W-1:0] raised;
  /* verilator lint_off UNUSEDSIGNAL */
  // the clamp leaves an int8 value, so the upper bits are sign copies
  logic signed [VALUE_W-1:0] clamped;
  /* verilator lint_on UNUSEDSIGNAL */

  // each stage selects its own fields by the slot of the beat it holds
  assign bias = recs[pslot_in].bias;
  assign scale = recs[pslot_terms].scale;
  assign shift = recs[pslot_round].shift;
  assign zy = recs[pslot_out].zy;
  assign clamp_lo = recs[pslot_out].clamp_lo;
  assign clamp_hi = recs[pslot_out].clamp_hi;

  // bias, and its negation for the negative scale terms
  always_ff @(posedge clk) begin
    biased  <= SUM_W'($signed(acc)) + SUM_W'($signed(bias));
    negated <= ~SUM_W'($signed(acc)) + ~SUM_W'($signed(bias)) + SUM_W'(2);
  end

  // scale terms
  for (genvar t = 0; t < SCALE_TERMS; t++) begin : g_term
    always_ff @(posedge clk) begin
      if (!scale[t].enable) begin
        term[t] <= '0;
      end else if (scale[t].sign) begin
        term[t] <= REQ_W'(negated) <<< scale[t].exp;
      end else begin
        term[t] <= REQ_W'(biased) <<< scale[t].exp;
      end
    end
  end

  // product
  always_ff @(posedge clk) begin
    pair_low  <= term[0] + term[1];
    pair_high <= term[2] + term[3];
  end

  always_ff @(posedge clk) begin
    product <= pair_low + pair_high;
  end

  // after the arithmetic shift a negative product with its half bit set moves up only when a
  // lower bit is set too, so its ties go away from zero as well
  for (genvar i = 0; i < REQ_W; i++) begin : g_mask
    assign half_mask[i]   = (32'(i) + 1 == 32'(shift));
    assign sticky_mask[i] = (32'(i) + 1 < 32'(shift));
  end

  assign shifted  = WINDOW_W'(product >>> shift);
  assign round_up = |(product & half_mask) && (!product[REQ_W-1] || |(product & sticky_mask));

  // the window keeps ten bits, beyond which the output saturates whatever the zero point
  always_comb begin
    fits = 1'b1;
    for (int i = WINDOW_W - 1; i < REQ_W - 1; i++) begin
      if ((i >= WINDOW_W - 1 + 32'(shift)) && (product[i] != product[REQ_W-1])) begin
        fits = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    window          <= shifted;
    window_fits     <= fits;
    window_round    <= round_up;
    window_negative <= product[REQ_W-1];
  end

  // zero point, saturation and clamp
  assign value = VALUE_W'(window) + VALUE_W'($signed(zy)) + VALUE_W'(window_round);
  assign lower = VALUE_W'($signed(clamp_lo));
  assign upper = VALUE_W'($signed(clamp_hi));

  // a product beyond the window lies outside every clamp range
  always_comb begin
    if (!window_fits) begin
      raised = window_negative ? lower : upper;
    end else if (value < lower) begin
      raised = lower;
    end else begin
      raised = value;
    end
    clamped = (raised > upper) ? upper : raised;
  end

  always_ff @(posedge clk) begin
    y   <= ACT_W'(clamped);
    sat <= !window_fits || (value > INT8_MAX) || (value < INT8_MIN);
  end

endmodule
