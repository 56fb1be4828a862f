interface gw_wgt_ctl_if;
  import gw_pkg::*;

  // one pulse per block copied into a stationary set, in fill order
  logic block_loaded;
  logic block_bad;
  logic [LAYER_W-1:0] block_layer;

  logic flush;

  // verilog_format: off
  modport seq(
      input block_loaded,
      input block_bad,
      input block_layer,
      output flush
  );
  modport wgt(
      output block_loaded,
      output block_bad,
      output block_layer,
      input flush
  );
  // verilog_format: on
endinterface
