`timescale 1ns / 10ps

module tb_nlu_gate_case;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_IRQ_STATUS = 12'h00c;
  localparam [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam [11:0] REG_ERR_STATUS = 12'h014;
  localparam [11:0] REG_ERR_DESC = 12'h018;
  localparam [11:0] REG_ERR_ADDR = 12'h01c;
  localparam [11:0] REG_STAGING = 12'h040;
  localparam [11:0] REG_PUSH = 12'h070;
  localparam [11:0] REG_REC_INFO = 12'h080;
  localparam [11:0] REG_REC_SATURATED = 12'h084;
  localparam [11:0] REG_REC_CYCLES = 12'h088;
  localparam [11:0] REG_REC_POP = 12'h08c;
  localparam [31:0] ID_VALUE = 32'h4757_2100;

  localparam integer DESC_WORDS = 12;
  localparam integer QUEUE_SLOTS = 8;
  localparam [3:0] CAUSE_OK = 4'd0;
  localparam [2:0] PROT_NONE = 3'b000;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

`include "gw_gate_bench.vh"

  gw_nlu_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(2'b00),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  // fixed burst attributes
  always @(negedge clk) begin
    if (m_axi_arvalid === 1'b1 && (m_axi_arid !== 4'h0 || m_axi_arlock !== 1'b0
        || m_axi_arcache !== CACHE_MODIFIABLE || m_axi_arprot !== PROT_NONE
        || m_axi_arqos !== 4'h0 || m_axi_araddr[3:0] !== 4'h0)) begin
      fail_note($sformatf("read burst at %h has id %h lock %b cache %b prot %b qos %h",
                          m_axi_araddr, m_axi_arid, m_axi_arlock, m_axi_arcache, m_axi_arprot,
                          m_axi_arqos));
    end
    if (m_axi_awvalid === 1'b1 && (m_axi_awid !== 4'h0 || m_axi_awlock !== 1'b0
        || m_axi_awcache !== CACHE_MODIFIABLE || m_axi_awprot !== PROT_NONE
        || m_axi_awqos !== 4'h0 || m_axi_awaddr[3:0] !== 4'h0)) begin
      fail_note($sformatf("write burst at %h has id %h lock %b cache %b prot %b qos %h",
                          m_axi_awaddr, m_axi_awid, m_axi_awlock, m_axi_awcache, m_axi_awprot,
                          m_axi_awqos));
    end
  end

  integer descriptor;
  integer index;
  reg [31:0] status;
  reg [31:0] info;
  reg [31:0] cycles;
  reg [31:0] descriptor_base;

  initial begin
    start_bench;
    if (layers > QUEUE_SLOTS) begin
      $display("TEST FAILED: %0d descriptors do not fit the %0d completion slots", layers,
               QUEUE_SLOTS);
      $finish;
    end

    // reset
    repeat (RESET_CYCLES) @(posedge clk);
    timeout = case_words[1] + RESET_CYCLES;
    rst_n_q <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;
    expect_read(REG_ID, ID_VALUE, 32'hffff_ffff);
    apb_write(REG_IRQ_ENABLE, 32'h3);

    // push every descriptor
    for (descriptor = 0; descriptor < layers; descriptor = descriptor + 1) begin
      descriptor_base = 3 + descriptor * LAYER_WORDS;
      for (index = 0; index < DESC_WORDS; index = index + 1) begin
        apb_write(REG_STAGING + 4 * index, case_words[descriptor_base+index]);
      end
      apb_write(REG_PUSH, 32'h0);
    end

    // wait for every record
    status = 32'h1;
    while (status[0] !== 1'b0) begin
      repeat (POLL_CYCLES) @(posedge clk);
      apb_read(REG_STATUS, status);
    end
    if (s_irq_done !== 1'b1 || s_irq_error !== 1'b0) begin
      fail_note($sformatf("irq_done %b irq_error %b after the last descriptor", s_irq_done,
                          s_irq_error));
    end
    expect_read(REG_STATUS, {layers[3:0], 5'b0, layers == QUEUE_SLOTS, 2'b0}, 32'hfff);
    expect_read(REG_ERR_STATUS, 32'h0, 32'hffff_ffff);
    expect_read(REG_ERR_DESC, 32'h0, 32'hffff_ffff);
    expect_read(REG_ERR_ADDR, 32'h0, 32'hffff_ffff);

    // completion records in push order
    for (descriptor = 0; descriptor < layers; descriptor = descriptor + 1) begin
      descriptor_base = 3 + descriptor * LAYER_WORDS;
      apb_read(REG_REC_INFO, info);
      if (info[31] !== 1'b1 || info[15:0] !== case_words[descriptor_base+12][15:0]
          || info[19:16] !== case_words[descriptor_base+13][3:0]) begin
        fail_note($sformatf("record %0d reads %h, expected tag %h cause %0d", descriptor, info,
                            case_words[descriptor_base+12], case_words[descriptor_base+13]));
      end
      expect_read(REG_REC_SATURATED, case_words[descriptor_base+14], 32'hffff_ffff);
      apb_read(REG_REC_CYCLES, cycles);
      if (info[19:16] === CAUSE_OK && cycles == 0) begin
        fail_note($sformatf("record %0d is OK with no cycles", descriptor));
      end
      $display("descriptor %0d tag %h ran %0d cycles", descriptor, info[15:0], cycles);
      apb_write(REG_REC_POP, 32'h0);
    end
    expect_read(REG_STATUS, 32'h0, 32'hfff);
    expect_read(REG_REC_INFO, 32'h0, 32'hffff_ffff);
    apb_write(REG_IRQ_STATUS, 32'h3);
    expect_read(REG_IRQ_STATUS, 32'h0, 32'h3);
    repeat (4) @(posedge clk);
    if (s_irq_done !== 1'b0) begin
      fail_note("irq_done still high after IRQ_STATUS was cleared");
    end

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
