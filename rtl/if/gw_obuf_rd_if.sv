interface gw_obuf_rd_if;
  import gw_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [OBUF_AW-1:0] req_addr;

  // returned in request order, never back-pressured
  logic rsp_valid;
  logic [WORD_W-1:0] rsp_data;

  // verilog_format: off
  modport dma(
      output req_valid,
      input req_ready,
      output req_addr,
      input rsp_valid,
      input rsp_data
  );
  modport post(
      input req_valid,
      output req_ready,
      input req_addr,
      output rsp_valid,
      output rsp_data
  );
  // verilog_format: on
endinterface
