interface gw_wr_req_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  wr_req_t req;

  // row i of the request is read from bank src + i at the same local word
  logic across;

  // one pulse per request, in request order
  logic src_done;
  logic done;
  logic done_err;

  modport seq(
      output valid,
      input ready,
      output req,
      output across,
      input src_done,
      input done,
      input done_err
  );
  modport dma(
      input valid,
      output ready,
      input req,
      input across,
      output src_done,
      output done,
      output done_err
  );
endinterface
