interface gw_beat_if;
  import gw_pkg::*;

  logic valid;
  logic [LANES-1:0][TAPS-1:0][ACT_W-1:0] act;
  logic [LANES-1:0][TAPS-1:0] pad;
  beat_tag_t tag;

  // verilog_format: off
  modport source(
      output valid,
      output act,
      output pad,
      output tag
  );
  modport sink(
      input valid,
      input act,
      input pad,
      input tag
  );
  modport monitor(
      input valid,
      input tag
  );
  // verilog_format: on
endinterface
