module gw_csr_range
  import gw_pkg::*;
#(
    parameter int FACTOR_W = 10,
    parameter int COUNT_W  = 4
) (
    input logic clk,
    input logic rst_n,

    // products over FACTOR_W steps, then one add per count of the sum state
    input logic mul_load,
    input logic mul_step,
    input logic sum,
    input logic [COUNT_W-1:0] count,

    // tensor layout
    input logic [  ADDR_W-1:0] base,
    input logic [  ADDR_W-1:0] ch_pitch,
    input logic [  ADDR_W-1:0] row_pitch,
    input logic [FACTOR_W-1:0] last_channel,
    input logic [FACTOR_W-1:0] last_row,
    input logic [  ADDR_W-1:0] last_byte,

    // address of the last byte, valid only without a wrap
    output logic [ADDR_W-1:0] last,
    output logic wrap
);

  localparam int PRODUCT_W = ADDR_W + FACTOR_W;

  logic [PRODUCT_W-1:0] ch_product;
  logic [PRODUCT_W-1:0] row_product;
  logic [ADDR_W-1:0] addend;
  logic [ADDR_W:0] total;

  gw_csr_mul #(
      .A_W(ADDR_W),
      .B_W(FACTOR_W)
  ) u_ch_mul (
      .clk(clk),
      .rst_n(rst_n),
      .load(mul_load),
      .step(mul_step),
      .multiplicand(ch_pitch),
      .multiplier(last_channel),
      .product(ch_product)
  );

  gw_csr_mul #(
      .A_W(ADDR_W),
      .B_W(FACTOR_W)
  ) u_row_mul (
      .clk(clk),
      .rst_n(rst_n),
      .load(mul_load),
      .step(mul_step),
      .multiplicand(row_pitch),
      .multiplier(last_row),
      .product(row_product)
  );

  // one 32-bit add per step, carries marking a wrap
  always_comb begin
    case (count)
      COUNT_W'(0): addend = ch_product[ADDR_W-1:0];
      COUNT_W'(1): addend = row_product[ADDR_W-1:0];
      default: addend = last_byte;
    endcase
  end

  assign total = {1'b0, (count == '0) ? base : last} + {1'b0, addend};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= '0;
      wrap <= 1'b0;
    end else if (sum) begin
      last <= total[ADDR_W-1:0];
      if (count == '0) begin
        wrap <= total[ADDR_W] || (ch_product[PRODUCT_W-1:ADDR_W] != '0)
            || (row_product[PRODUCT_W-1:ADDR_W] != '0);
      end else begin
        wrap <= wrap || total[ADDR_W];
      end
    end
  end

endmodule
