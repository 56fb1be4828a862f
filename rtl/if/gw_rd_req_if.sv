interface gw_rd_req_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  rd_req_t req;

  // verilog_format: off
  modport seq(
      output valid,
      input ready,
      output req
  );
  modport dma(
      input valid,
      output ready,
      input req
  );
  // verilog_format: on
endinterface
