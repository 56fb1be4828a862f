module gw_nlu_exp
  import gw_nlu_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic u_over,
    input logic [U_W-1:0] u,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [EXP_W-1:0] value
);

  localparam int STEP_STAGES = 3;
  localparam int STEPS = 4;
  localparam int STAGES = 1 + STEPS * STEP_STAGES + 1;
  localparam int ROUND_SHIFT = CHAIN_FRAC - EXP_FRAC;
  localparam logic [CHAIN_W-1:0] ROUND_HALF = CHAIN_W'(1) << (ROUND_SHIFT - 1);

  // the stage after which each later chunk's factor is looked up
  localparam int LOOKUP2 = 1 + STEP_STAGES - 1;
  localparam int LOOKUP3 = LOOKUP2 + STEP_STAGES;
  localparam int LOOKUP4 = LOOKUP3 + STEP_STAGES;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic over;
    logic [CHUNK2_W-1:0] chunk2;
    logic [CHUNK3_W-1:0] chunk3;
    logic [CHUNK4_W-1:0] chunk4;
  } side_t;

  logic [STAGES:1] valid;
  side_t side_in;
  side_t [STAGES:1] side;

  logic [CHAIN_W-1:0] lookup0;
  logic [CHAIN_W-1:0] lookup1;
  logic [CHAIN_W-1:0] lookup2;
  logic [CHAIN_W-1:0] lookup3;
  logic [CHAIN_W-1:0] lookup4;
  logic [CHAIN_W-1:0] factor0;
  logic [CHAIN_W-1:0] factor1;
  logic [CHAIN_W-1:0] factor2;
  logic [CHAIN_W-1:0] factor3;
  logic [CHAIN_W-1:0] factor4;
  logic [CHAIN_W-1:0] product1;
  logic [CHAIN_W-1:0] product2;
  logic [CHAIN_W-1:0] product3;
  logic [CHAIN_W-1:0] product4;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rounding drops the low bits
  logic [CHAIN_W-1:0] rounding_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  // chunks and tag
  assign side_in = '{
          tag: in_tag,
          over: u_over,
          chunk2: u[U_FRAC_W-CHUNK1_W-1-:CHUNK2_W],
          chunk3: u[CHUNK4_W+:CHUNK3_W],
          chunk4: u[CHUNK4_W-1:0]
      };

  always_ff @(posedge clk) begin
    side[1] <= side_in;
    for (int s = 2; s <= STAGES; s++) begin
      side[s] <= side[s-1];
    end
  end

  // chunk tables, each read one stage ahead of its product
  gw_nlu_exp_tables u_tables (
      .index0 (u[U_W-1-:U_INT_W]),
      .index1 (u[U_FRAC_W-1-:CHUNK1_W]),
      .index2 (side[LOOKUP2].chunk2),
      .index3 (side[LOOKUP3].chunk3),
      .index4 (side[LOOKUP4].chunk4),
      .factor0(lookup0),
      .factor1(lookup1),
      .factor2(lookup2),
      .factor3(lookup3),
      .factor4(lookup4)
  );

  always_ff @(posedge clk) begin
    factor0 <= lookup0;
    factor1 <= lookup1;
    factor2 <= lookup2;
    factor3 <= lookup3;
    factor4 <= lookup4;
  end

  // product chain
  gw_nlu_exp_step u_step1 (
      .clk        (clk),
      .product_in (factor0),
      .factor     (factor1),
      .product_out(product1)
  );

  gw_nlu_exp_step u_step2 (
      .clk        (clk),
      .product_in (product1),
      .factor     (factor2),
      .product_out(product2)
  );

  gw_nlu_exp_step u_step3 (
      .clk        (clk),
      .product_in (product2),
      .factor     (factor3),
      .product_out(product3)
  );

  gw_nlu_exp_step u_step4 (
      .clk        (clk),
      .product_in (product3),
      .factor     (factor4),
      .product_out(product4)
  );

  // final rounding to units of 2^-36
  assign rounding_sum = product4 + ROUND_HALF;

  always_ff @(posedge clk) begin
    if (side[STAGES-1].over) begin
      value <= '0;
    end else begin
      value <= rounding_sum[CHAIN_W-1:ROUND_SHIFT];
    end
  end

  assign out_valid = valid[STAGES];
  assign out_tag   = side[STAGES].tag;

endmodule
