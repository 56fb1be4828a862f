module gw_gate_fakeram #(
    parameter integer ADDR_BITS = 8,
    parameter integer DATA_BITS = 256
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_BITS-1:0] addr_in,
    input [DATA_BITS-1:0] wd_in,
    output reg [DATA_BITS-1:0] rd_out
);

  reg [DATA_BITS-1:0] mem[0:(1<<ADDR_BITS)-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
