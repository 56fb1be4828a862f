module gw_dma_rd_flat
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,
    // read requests
    input logic rd_req_valid,
    output logic rd_req_ready,
    input rd_req_t rd_req,
    // AXI read address and data
    output logic ar_valid,
    input logic ar_ready,
    output logic [ADDR_W-1:0] ar_addr,
    output logic [AXI_LEN_W-1:0] ar_len,
    input logic r_valid,
    output logic r_ready,
    input logic [AXI_DATA_W-1:0] r_data,
    input logic [1:0] r_resp,
    input logic r_last,
    // activation fill
    output logic fill_act_valid,
    input logic fill_act_ready,
    output logic [STORE_AW-1:0] fill_act_addr,
    output logic [WORD_W-1:0] fill_act_data,
    output logic fill_act_line_end,
    output logic fill_act_req_end,
    output logic [LAYER_W-1:0] fill_act_layer,
    output logic fill_act_err,
    // weight fill
    output logic fill_wgt_valid,
    input logic fill_wgt_ready,
    output logic [STORE_AW-1:0] fill_wgt_addr,
    output logic [WORD_W-1:0] fill_wgt_data,
    output logic fill_wgt_line_end,
    output logic fill_wgt_req_end,
    output logic [LAYER_W-1:0] fill_wgt_layer,
    output logic fill_wgt_err,
    // parameter fill
    output logic fill_param_valid,
    input logic fill_param_ready,
    output logic [STORE_AW-1:0] fill_param_addr,
    output logic [WORD_W-1:0] fill_param_data,
    output logic fill_param_line_end,
    output logic fill_param_req_end,
    output logic [LAYER_W-1:0] fill_param_layer,
    output logic fill_param_err,
    // errors and state
    output logic err_valid,
    input logic err_ready,
    output dma_err_t err,
    output logic idle
);

  gw_rd_req_if rd_req_bus ();
  gw_fill_if fill_act ();
  gw_fill_if fill_wgt ();
  gw_fill_if fill_param ();

  // read requests
  assign rd_req_bus.valid = rd_req_valid;
  assign rd_req_ready = rd_req_bus.ready;
  assign rd_req_bus.req = rd_req;

  // activation fill
  assign fill_act_valid = fill_act.valid;
  assign fill_act.ready = fill_act_ready;
  assign fill_act_addr = fill_act.addr;
  assign fill_act_data = fill_act.data;
  assign fill_act_line_end = fill_act.line_end;
  assign fill_act_req_end = fill_act.req_end;
  assign fill_act_layer = fill_act.layer;
  assign fill_act_err = fill_act.err;

  // weight fill
  assign fill_wgt_valid = fill_wgt.valid;
  assign fill_wgt.ready = fill_wgt_ready;
  assign fill_wgt_addr = fill_wgt.addr;
  assign fill_wgt_data = fill_wgt.data;
  assign fill_wgt_line_end = fill_wgt.line_end;
  assign fill_wgt_req_end = fill_wgt.req_end;
  assign fill_wgt_layer = fill_wgt.layer;
  assign fill_wgt_err = fill_wgt.err;

  // parameter fill
  assign fill_param_valid = fill_param.valid;
  assign fill_param.ready = fill_param_ready;
  assign fill_param_addr = fill_param.addr;
  assign fill_param_data = fill_param.data;
  assign fill_param_line_end = fill_param.line_end;
  assign fill_param_req_end = fill_param.req_end;
  assign fill_param_layer = fill_param.layer;
  assign fill_param_err = fill_param.err;

  gw_dma_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .rd_req(rd_req_bus.dma),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r_data(r_data),
      .r_resp(r_resp),
      .r_last(r_last),
      .fill_act(fill_act.source),
      .fill_wgt(fill_wgt.source),
      .fill_param(fill_param.source),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err(err),
      .idle(idle)
  );

endmodule
