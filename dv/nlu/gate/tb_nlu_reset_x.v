`timescale 1ns / 10ps

module tb_nlu_reset_x;

  localparam [31:0] ID_VALUE = 32'h4757_2100;

  `include "gw_gate_reset.vh"

  // netlist
  gw_nlu_top dut (
      `include "gw_gate_ports.vh"
  );

endmodule
