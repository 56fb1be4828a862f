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

// macros of the netlist
module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);

  gw_gate_fakeram #(.ADDR_BITS(8)) u_ram (.*);

endmodule

module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);

  gw_gate_fakeram #(.ADDR_BITS(6)) u_ram (.*);

endmodule
