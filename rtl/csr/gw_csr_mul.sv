module gw_csr_mul #(
    parameter int A_W = 32,
    parameter int B_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic step,
    input logic [A_W-1:0] multiplicand,
    input logic [B_W-1:0] multiplier,
    output logic [A_W+B_W-1:0] product
);

  // multiplier bits go least significant first to keep the adder A_W bits wide, and the
  // caller must hold the multiplicand through all B_W steps
  logic [A_W-1:0] upper;
  logic [B_W-1:0] lower;
  logic [  A_W:0] sum;

  assign sum = lower[0] ? {1'b0, upper} + {1'b0, multiplicand} : {1'b0, upper};
  assign product = {upper, lower};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper <= '0;
      lower <= '0;
    end else if (load) begin
      upper <= '0;
      lower <= multiplier;
    end else if (step) begin
      upper <= sum[A_W:1];
      lower <= {sum[0], lower[B_W-1:1]};
    end
  end

endmodule
