module gw_dma_wr_flat
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,
    // write requests
    input logic wr_req_valid,
    output logic wr_req_ready,
    input wr_req_t wr_req,
    input logic wr_req_across,
    output logic wr_req_src_done,
    output logic wr_req_done,
    output logic wr_req_done_err,
    // output buffer reads
    output logic obuf_req_valid,
    input logic obuf_req_ready,
    output logic [OBUF_AW-1:0] obuf_req_addr,
    input logic obuf_rsp_valid,
    input logic [WORD_W-1:0] obuf_rsp_data,
    // AXI write address, data and response
    output logic aw_valid,
    input logic aw_ready,
    output logic [ADDR_W-1:0] aw_addr,
    output logic [AXI_LEN_W-1:0] aw_len,
    output logic w_valid,
    input logic w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic w_last,
    input logic b_valid,
    output logic b_ready,
    input logic [1:0] b_resp,
    // errors and state
    output logic err_valid,
    input logic err_ready,
    output dma_err_t err,
    output logic idle
);

  gw_wr_req_if wr_req_bus ();
  gw_obuf_rd_if obuf ();

  // write requests
  assign wr_req_bus.valid = wr_req_valid;
  assign wr_req_ready = wr_req_bus.ready;
  assign wr_req_bus.req = wr_req;
  assign wr_req_bus.across = wr_req_across;
  assign wr_req_src_done = wr_req_bus.src_done;
  assign wr_req_done = wr_req_bus.done;
  assign wr_req_done_err = wr_req_bus.done_err;

  // output buffer reads
  assign obuf_req_valid = obuf.req_valid;
  assign obuf.req_ready = obuf_req_ready;
  assign obuf_req_addr = obuf.req_addr;
  assign obuf.rsp_valid = obuf_rsp_valid;
  assign obuf.rsp_data = obuf_rsp_data;

  gw_dma_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .wr_req(wr_req_bus.dma),
      .obuf(obuf.dma),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_resp(b_resp),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err(err),
      .idle(idle)
  );

endmodule
