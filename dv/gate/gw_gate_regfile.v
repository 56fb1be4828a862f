module gw_gate_regfile #(
    parameter integer ADDR_BITS = 6,
    parameter integer DATA_BITS = 64
) (
    input rclk,
    input ren_in,
    input [ADDR_BITS-1:0] raddr_in,
    output reg [DATA_BITS-1:0] rdata_out,
    input wclk,
    input wen_in,
    input [ADDR_BITS-1:0] waddr_in,
    input [DATA_BITS-1:0] wdata_in,
    input [DATA_BITS-1:0] wmask_in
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

  // write through the mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      // an unknown enable or address leaves every word it may reach unknown
      for (word = 0; word < WORDS; word = word + 1) begin
        if (may_select(waddr_in, word)) begin
          mem[word] <= {DATA_BITS{1'bx}};
        end
      end
    end
  end

  // the output holds between reads
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {DATA_BITS{1'bx}};
    end
  end

endmodule

// macros of the nonlinear unit's netlist, with the pin names of their liberty files
module fakeregfile_128x64 (
    input rclk,
    input ren_in,
    input [6:0] raddr_in,
    output [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  gw_gate_regfile #(
      .ADDR_BITS(7),
      .DATA_BITS(64)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  gw_gate_regfile #(
      .ADDR_BITS(6),
      .DATA_BITS(64)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  gw_gate_regfile #(
      .ADDR_BITS(5),
      .DATA_BITS(46)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule
