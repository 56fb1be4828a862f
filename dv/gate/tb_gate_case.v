`timescale 1ns / 10ps

module tb_gate_case;

  localparam [11:0] REG_REC_ACTIVE = 12'h088;
  localparam [11:0] REG_REC_POP = 12'h098;
  localparam [31:0] ID_VALUE = 32'h4757_0100;

  `include "gw_gate_bench.vh"

  // netlist
  gw_top dut (
      `include "gw_gate_ports.vh"
  );

  integer layer;
  reg [31:0] info;
  reg [31:0] active;

  initial begin
    start_bench;
    release_reset;
    apb_write(REG_IRQ_ENABLE, 32'h1);
    push_layers;

    wait_for_records;
    expect_read(REG_STATUS, layers << 8, 32'hfff);
    expect_read(REG_ERR_STATUS, 32'h0, 32'hffff_ffff);

    // completion records in push order
    for (layer = 0; layer < layers; layer = layer + 1) begin
      check_record(layer, info);
      apb_read(REG_REC_ACTIVE, active);
      $display("layer %0d tag %h active %0d cycles", layer, info[15:0], active);
      apb_write(REG_REC_POP, 32'h0);
    end
    clear_interrupts;

    // output bytes against the model
    compare_memory;
    finish_test;
  end

endmodule
