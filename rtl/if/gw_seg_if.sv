interface gw_seg_if;
  import gw_pkg::*;

  logic valid;
  logic ready;
  seg_t seg;

  // one pulse when the last beat of a segment has issued
  logic done;

  // clears ring state after a drain
  logic flush;

  // verilog_format: off
  modport seq(
      output valid,
      input ready,
      output seg,
      input done,
      output flush
  );
  modport act_buf(
      input valid,
      output ready,
      input seg,
      output done,
      input flush
  );
  // verilog_format: on
endinterface
