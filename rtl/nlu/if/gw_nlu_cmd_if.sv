interface gw_nlu_cmd_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // one command per read request, in request order
  logic valid;
  logic ready;
  nlu_cmd_t cmd;

  // layers whose commands and words are dropped
  logic [QUEUE_DEPTH-1:0] squash;

  // one-cycle pulse at the end of a drain, clears every datapath queue and pipeline
  logic flush;

  // verilog_format: off
  modport seq(
      output valid,
      input ready,
      output cmd,
      output squash,
      output flush
  );

  modport dp(
      input valid,
      output ready,
      input cmd,
      input squash,
      input flush
  );

  modport ctl(
      input squash,
      input flush
  );
  // verilog_format: on
endinterface
