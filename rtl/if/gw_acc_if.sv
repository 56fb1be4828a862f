interface gw_acc_if;
  import gw_pkg::*;

  // last-pass pixels only
  logic valid;
  logic [LANES-1:0][ACC_W-1:0] acc;
  beat_tag_t tag;

  // verilog_format: off
  modport source(
      output valid,
      output acc,
      output tag
  );
  modport sink(
      input valid,
      input acc,
      input tag
  );
  // verilog_format: on
endinterface
