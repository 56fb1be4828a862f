interface gw_nlu_retire_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // one pulse per command that was not dropped, in command order
  logic valid;
  logic [LAYER_W-1:0] layer;
  nlu_pass_e pass;
  logic [SAT_COUNT_W-1:0] saturated;

  // verilog_format: off
  modport out(
      output valid,
      output layer,
      output pass,
      output saturated
  );

  modport seq(
      input valid,
      input layer,
      input pass,
      input saturated
  );
  // verilog_format: on
endinterface
