interface gw_lane_if;
  import gw_pkg::*;

  logic valid;
  logic [LANES-1:0][ACC_W-1:0] sum;
  beat_tag_t tag;

  // verilog_format: off
  modport source(
      output valid,
      output sum,
      output tag
  );
  modport sink(
      input valid,
      input sum,
      input tag
  );
  // verilog_format: on
endinterface
