`timescale 1ns / 10ps

module tb_gate_case;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_IRQ_STATUS = 12'h00c;
  localparam [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam [11:0] REG_ERR_STATUS = 12'h014;
  localparam [11:0] REG_STAGING = 12'h040;
  localparam [11:0] REG_PUSH = 12'h070;
  localparam [11:0] REG_REC_INFO = 12'h080;
  localparam [11:0] REG_REC_SATURATED = 12'h084;
  localparam [11:0] REG_REC_ACTIVE = 12'h088;
  localparam [11:0] REG_REC_POP = 12'h098;
  localparam [31:0] ID_VALUE = 32'h4757_0100;

`include "gw_gate_bench.vh"

  gw_top dut (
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

  integer layer;
  integer index;
  reg [31:0] status;
  reg [31:0] info;
  reg [31:0] active;
  reg [31:0] layer_base;

  initial begin
    start_bench;

    // reset
    repeat (RESET_CYCLES) @(posedge clk);
    timeout = case_words[1] + RESET_CYCLES;
    rst_n_q <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;
    expect_read(REG_ID, ID_VALUE, 32'hffff_ffff);
    apb_write(REG_IRQ_ENABLE, 32'h1);

    // push every layer
    for (layer = 0; layer < layers; layer = layer + 1) begin
      layer_base = 3 + layer * LAYER_WORDS;
      for (index = 0; index < 12; index = index + 1) begin
        apb_write(REG_STAGING + 4 * index, case_words[layer_base+index]);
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
      fail_note($sformatf("irq_done %b irq_error %b after the last layer", s_irq_done,
                          s_irq_error));
    end
    expect_read(REG_STATUS, layers << 8, 32'hfff);
    expect_read(REG_ERR_STATUS, 32'h0, 32'hffff_ffff);

    // completion records in push order
    for (layer = 0; layer < layers; layer = layer + 1) begin
      layer_base = 3 + layer * LAYER_WORDS;
      apb_read(REG_REC_INFO, info);
      if (info[31] !== 1'b1 || info[15:0] !== case_words[layer_base+12][15:0]
          || info[19:16] !== case_words[layer_base+13][3:0]) begin
        fail_note($sformatf("record %0d reads %h, expected tag %h cause %0d", layer, info,
                            case_words[layer_base+12], case_words[layer_base+13]));
      end
      expect_read(REG_REC_SATURATED, case_words[layer_base+14], 32'hffff_ffff);
      apb_read(REG_REC_ACTIVE, active);
      $display("layer %0d tag %h active %0d cycles", layer, info[15:0], active);
      apb_write(REG_REC_POP, 32'h0);
    end
    apb_write(REG_IRQ_STATUS, 32'h3);
    expect_read(REG_IRQ_STATUS, 32'h0, 32'h3);
    repeat (4) @(posedge clk);
    if (s_irq_done !== 1'b0) begin
      fail_note("irq_done still high after IRQ_STATUS was cleared");
    end

    // output bytes against the model
    compare_memory;
    finish_test;
  end

endmodule
