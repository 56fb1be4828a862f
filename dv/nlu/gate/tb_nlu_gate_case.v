`timescale 1ns / 10ps

module tb_nlu_gate_case;

  localparam [11:0] REG_ERR_DESC = 12'h018;
  localparam [11:0] REG_ERR_ADDR = 12'h01c;
  localparam [11:0] REG_REC_CYCLES = 12'h088;
  localparam [11:0] REG_REC_POP = 12'h08c;
  localparam [31:0] ID_VALUE = 32'h4757_2100;

  localparam integer QUEUE_SLOTS = 8;
  localparam [3:0] CAUSE_OK = 4'd0;
  localparam [2:0] PROT_NONE = 3'b000;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

  `include "gw_gate_bench.vh"

  // netlist
  gw_nlu_top dut (
      `include "gw_gate_ports.vh"
  );

  // fixed burst attributes
  task automatic check_attributes;
    input string channel;
    input [31:0] address;
    input [3:0] id;
    input lock;
    input [3:0] cache;
    input [2:0] prot;
    input [3:0] qos;
    begin
      if (id !== 4'h0 || lock !== 1'b0 || cache !== CACHE_MODIFIABLE || prot !== PROT_NONE
          || qos !== 4'h0 || address[3:0] !== 4'h0) begin
        fail_note($sformatf(
                  "%0s burst at %h has id %h lock %b cache %b prot %b qos %h",
                  channel,
                  address,
                  id,
                  lock,
                  cache,
                  prot,
                  qos
                  ));
      end
    end
  endtask

  always @(negedge clk) begin
    if (m_axi_arvalid === 1'b1) begin
      check_attributes("read", m_axi_araddr, m_axi_arid, m_axi_arlock, m_axi_arcache, m_axi_arprot,
                       m_axi_arqos);
    end
    if (m_axi_awvalid === 1'b1) begin
      check_attributes("write", m_axi_awaddr, m_axi_awid, m_axi_awlock, m_axi_awcache, m_axi_awprot,
                       m_axi_awqos);
    end
  end

  integer descriptor;
  integer index;
  reg [31:0] info;
  reg [31:0] cycles;

  initial begin
    start_bench;
    if (layers > QUEUE_SLOTS) begin
      $display("TEST FAILED: %0d descriptors do not fit the %0d completion slots", layers,
               QUEUE_SLOTS);
      $finish;
    end

    release_reset;
    apb_write(REG_IRQ_ENABLE, 32'h3);
    push_layers;

    wait_for_records;
    expect_read(REG_STATUS, {layers[3:0], 5'b0, layers == QUEUE_SLOTS, 2'b0}, 32'hfff);
    expect_read(REG_ERR_STATUS, 32'h0, 32'hffff_ffff);
    expect_read(REG_ERR_DESC, 32'h0, 32'hffff_ffff);
    expect_read(REG_ERR_ADDR, 32'h0, 32'hffff_ffff);

    // completion records in push order
    for (descriptor = 0; descriptor < layers; descriptor = descriptor + 1) begin
      check_record(descriptor, info);
      apb_read(REG_REC_CYCLES, cycles);
      if (info[19:16] === CAUSE_OK && cycles == 0) begin
        fail_note($sformatf("record %0d is OK with no cycles", descriptor));
      end
      $display("descriptor %0d tag %h ran %0d cycles", descriptor, info[15:0], cycles);
      apb_write(REG_REC_POP, 32'h0);
    end
    expect_read(REG_STATUS, 32'h0, 32'hfff);
    expect_read(REG_REC_INFO, 32'h0, 32'hffff_ffff);
    clear_interrupts;

    // output bytes against the model, each written once
    compare_memory;
    for (index = 0; index < WINDOW_BYTES; index = index + 1) begin
      if (rewritten[index]) begin
        fail_note($sformatf("byte %h written more than once", window_base + index));
      end
    end
    finish_test;
  end

endmodule
