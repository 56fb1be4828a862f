interface gw_mult_if;
  import gw_pkg::*;

  // generator g holds d, 3d, 5d and 7d with d = x - zx
  logic valid;
  logic [GENS-1:0][MULTIPLES-1:0][MULT_W-1:0] mult;
  beat_tag_t tag;

  // verilog_format: off
  modport source(
      output valid,
      output mult,
      output tag
  );
  modport sink(
      input valid,
      input mult,
      input tag
  );
  modport monitor(
      input valid,
      input tag
  );
  // verilog_format: on
endinterface
