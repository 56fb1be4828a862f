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

  localparam integer WORDS = 1 << ADDR_BITS;

  reg [DATA_BITS-1:0] mem[0:WORDS-1];

  integer word;

  // an unknown address bit may decode either way
  function may_select;
    input [ADDR_BITS-1:0] address;
    input integer index;
    integer bit_index;
    begin
      may_select = 1'b1;
      for (bit_index = 0; bit_index < ADDR_BITS; bit_index = bit_index + 1) begin
        if (address[bit_index] !== 1'bx && address[bit_index] !== 1'bz
            && address[bit_index] !== index[bit_index]) begin
          may_select = 1'b0;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // an unknown control or address leaves every word it may write and the output unknown
      if (we_in !== 1'b0) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          if (may_select(addr_in, word)) begin
            mem[word] <= {DATA_BITS{1'bx}};
          end
        end
      end
      if (we_in !== 1'b1) begin
        rd_out <= {DATA_BITS{1'bx}};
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
