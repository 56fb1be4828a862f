module tb_nlu_top;
  import gw_tb_pkg::*;
  import gw_nlu_tb_pkg::*;

  logic clk;

  gw_tb_apb_if apb (.clk(clk));
  gw_tb_axi_if axi (
      .clk(clk),
      .rst_n(apb.rst_n)
  );

  gw_nlu_top dut (
      .clk(clk),
      .rst_n(apb.rst_n),
      .paddr(apb.paddr),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock(axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_awqos(axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .m_axi_arid(axi.arid),
      .m_axi_araddr(axi.araddr),
      .m_axi_arlen(axi.arlen),
      .m_axi_arsize(axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock(axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot(axi.arprot),
      .m_axi_arqos(axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid(axi.rid),
      .m_axi_rdata(axi.rdata),
      .m_axi_rresp(axi.rresp),
      .m_axi_rlast(axi.rlast),
      .m_axi_rvalid(axi.rvalid),
      .m_axi_rready(axi.rready),
      .irq_done(apb.irq_done),
      .irq_error(apb.irq_error)
  );

  gw_nlu_tb_env env;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // the bus starts in reset so that the first edge already sees rst_n low
  initial begin
    apb.rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    env = new(apb, axi);
    env.run();
  end

  always @(posedge clk) if (env != null) env.step();
endmodule
