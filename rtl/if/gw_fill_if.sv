interface gw_fill_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  logic [STORE_AW-1:0] addr;
  logic [WORD_W-1:0] data;
  logic line_end;
  logic req_end;
  logic [LAYER_W-1:0] layer;
  logic err;

  modport source(
      output valid,
      input ready,
      output addr,
      output data,
      output line_end,
      output req_end,
      output layer,
      output err
  );

  modport sink(
      input valid,
      output ready,
      input addr,
      input data,
      input line_end,
      input req_end,
      input layer,
      input err
  );

  modport monitor(
      input valid,
      input ready,
      input addr,
      input data,
      input line_end,
      input req_end,
      input layer,
      input err
  );
endinterface
