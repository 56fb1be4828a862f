interface gw_dma_ctl_if;
  import gw_pkg::*;

  // layers whose remaining traffic is dropped
  logic [QUEUE_DEPTH-1:0] squash;

  // nothing queued and nothing outstanding
  logic rd_idle;
  logic wr_idle;

  // first bad response of each burst
  logic err_valid;
  logic err_write;
  logic [LAYER_W-1:0] err_layer;
  axi_resp_e err_resp;
  logic [ADDR_W-1:0] err_addr;

  modport seq(
      output squash,
      input rd_idle,
      input wr_idle,
      input err_valid,
      input err_write,
      input err_layer,
      input err_resp,
      input err_addr
  );

  modport dma(
      input squash,
      output rd_idle,
      output wr_idle,
      output err_valid,
      output err_write,
      output err_layer,
      output err_resp,
      output err_addr
  );
endinterface
