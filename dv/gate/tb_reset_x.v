`timescale 1ns / 10ps

module tb_reset_x;

  localparam [31:0] ID_VALUE = 32'h4757_0100;

  `include "gw_gate_reset.vh"

  // netlist
  gw_top dut (
      `include "gw_gate_ports.vh"
  );

endmodule
