module gw_dma
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_axi_if.manager axi,
    gw_rd_req_if.dma rd_req,
    gw_wr_req_if.dma wr_req,
    gw_dma_ctl_if.dma ctl,
    gw_fill_if.source fill_act,
    gw_fill_if.source fill_wgt,
    gw_fill_if.source fill_param,
    gw_obuf_rd_if.dma obuf
);

  localparam logic [2:0] AXI_SIZE_BEAT = 3'(LANE_W);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // read engine
  logic ar_valid;
  logic r_ready;
  logic rd_err_valid;
  logic rd_err_ready;
  dma_err_t rd_err;

  gw_dma_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .squash(ctl.squash),
      .rd_req(rd_req),
      .ar_valid(ar_valid),
      .ar_ready(axi.arready),
      .ar_addr(axi.araddr),
      .ar_len(axi.arlen),
      .r_valid(axi.rvalid),
      .r_ready(r_ready),
      .r_data(axi.rdata),
      .r_resp(axi.rresp),
      .r_last(axi.rlast),
      .fill_act(fill_act),
      .fill_wgt(fill_wgt),
      .fill_param(fill_param),
      .err_valid(rd_err_valid),
      .err_ready(rd_err_ready),
      .err(rd_err),
      .idle(ctl.rd_idle)
  );

  // write engine
  logic aw_valid;
  logic w_valid;
  logic b_ready;
  logic wr_err_valid;
  logic wr_err_ready;
  dma_err_t wr_err;

  gw_dma_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .squash(ctl.squash),
      .wr_req(wr_req),
      .obuf(obuf),
      .aw_valid(aw_valid),
      .aw_ready(axi.awready),
      .aw_addr(axi.awaddr),
      .aw_len(axi.awlen),
      .w_valid(w_valid),
      .w_ready(axi.wready),
      .w_data(axi.wdata),
      .w_strb(axi.wstrb),
      .w_last(axi.wlast),
      .b_valid(axi.bvalid),
      .b_ready(b_ready),
      .b_resp(axi.bresp),
      .err_valid(wr_err_valid),
      .err_ready(wr_err_ready),
      .err(wr_err),
      .idle(ctl.wr_idle)
  );

  // nothing is offered or accepted in reset
  assign axi.arvalid = rst_n && ar_valid;
  assign axi.rready = rst_n && r_ready;
  assign axi.awvalid = rst_n && aw_valid;
  assign axi.wvalid = rst_n && w_valid;
  assign axi.bready = rst_n && b_ready;

  assign axi.arid = '0;
  assign axi.arsize = AXI_SIZE_BEAT;
  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arlock = 1'b0;
  assign axi.arcache = AXI_CACHE_MODIFIABLE;
  assign axi.arprot = '0;
  assign axi.arqos = '0;
  assign axi.awid = '0;
  assign axi.awsize = AXI_SIZE_BEAT;
  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awlock = 1'b0;
  assign axi.awcache = AXI_CACHE_MODIFIABLE;
  assign axi.awprot = '0;
  assign axi.awqos = '0;

  // error reports, read and write taking turns
  logic prefer_read;
  logic take_read;
  logic take_write;

  assign rd_err_ready = !wr_err_valid || prefer_read;
  assign wr_err_ready = !rd_err_valid || !prefer_read;
  assign take_read = rd_err_valid && rd_err_ready;
  assign take_write = wr_err_valid && wr_err_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read   <= 1'b0;
      ctl.err_valid <= 1'b0;
      ctl.err_write <= 1'b0;
      ctl.err_layer <= '0;
      ctl.err_resp  <= RESP_OKAY;
      ctl.err_addr  <= '0;
    end else begin
      ctl.err_valid <= take_read || take_write;
      if (take_read) begin
        prefer_read   <= 1'b0;
        ctl.err_write <= 1'b0;
        ctl.err_layer <= rd_err.layer;
        ctl.err_resp  <= rd_err.resp;
        ctl.err_addr  <= rd_err.addr;
      end else if (take_write) begin
        prefer_read   <= 1'b1;
        ctl.err_write <= 1'b1;
        ctl.err_layer <= wr_err.layer;
        ctl.err_resp  <= wr_err.resp;
        ctl.err_addr  <= wr_err.addr;
      end
    end
  end

endmodule
