module gw_nlu_top
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 completer
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // AXI4 manager, write address
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // write response
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    // read address
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // read data
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // interrupts
    output logic irq_done,
    output logic irq_error
);

  gw_apb_if apb ();
  gw_axi_if axi ();
  gw_nlu_desc_if desc_bus ();
  gw_rd_req_if rd_req ();
  gw_wr_req_if wr_req ();
  gw_dma_ctl_if dma_ctl ();
  gw_fill_if fill_in ();
  gw_fill_if fill_unused_wgt ();
  gw_fill_if fill_unused_param ();
  gw_obuf_rd_if obuf_rd ();
  gw_nlu_cmd_if cmd_bus ();
  gw_nlu_retire_if retire ();
  gw_nlu_eval_if eval_bus ();
  gw_nlu_twrite_if twrite ();
  gw_nlu_recip_if recip ();
  gw_nlu_slot_if slot_bus ();
  gw_nlu_beat_if beat ();

  // APB
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // AXI write address
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awlock = axi.awlock;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_awqos = axi.awqos;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready = m_axi_awready;

  // AXI write data
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign m_axi_wvalid = axi.wvalid;
  assign axi.wready = m_axi_wready;

  // AXI write response
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready;

  // AXI read address
  assign m_axi_arid = axi.arid;
  assign m_axi_araddr = axi.araddr;
  assign m_axi_arlen = axi.arlen;
  assign m_axi_arsize = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arlock = axi.arlock;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot = axi.arprot;
  assign m_axi_arqos = axi.arqos;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready = m_axi_arready;

  // AXI read data
  assign axi.rid = m_axi_rid;
  assign axi.rdata = m_axi_rdata;
  assign axi.rresp = m_axi_rresp;
  assign axi.rlast = m_axi_rlast;
  assign axi.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi.rready;

  gw_nlu_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb.completer),
      .desc(desc_bus.csr),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  gw_nlu_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc_bus.seq),
      .rd_req(rd_req.seq),
      .wr_req(wr_req.seq),
      .dma_ctl(dma_ctl.seq),
      .cmd(cmd_bus.seq),
      .retire(retire.seq),
      .eval(eval_bus.seq)
  );

  gw_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .axi(axi.manager),
      .rd_req(rd_req.dma),
      .wr_req(wr_req.dma),
      .ctl(dma_ctl.dma),
      .fill_act(fill_in.source),
      .fill_wgt(fill_unused_wgt.source),
      .fill_param(fill_unused_param.source),
      .obuf(obuf_rd.dma)
  );

  // every read request names the input client, so the other two fills never run
  assign fill_unused_wgt.ready   = 1'b1;
  assign fill_unused_param.ready = 1'b1;

  gw_nlu_eval u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .eval(eval_bus.eval),
      .twrite(twrite.eval),
      .recip(recip.eval),
      .ctl(cmd_bus.ctl)
  );

  gw_nlu_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .fill(fill_in.sink),
      .cmd(cmd_bus.dp),
      .twrite(twrite.store),
      .slot(slot_bus.table_side)
  );

  gw_nlu_reduce u_reduce (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_bus.reduce_side),
      .recip(recip.reduce),
      .beat (beat.source),
      .ctl  (cmd_bus.ctl)
  );

  gw_nlu_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .beat(beat.sink),
      .obuf(obuf_rd.post),
      .retire(retire.out),
      .ctl(cmd_bus.ctl)
  );

endmodule
