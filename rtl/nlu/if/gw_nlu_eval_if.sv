interface gw_nlu_eval_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // table fill requests, one per descriptor
  logic req_valid;
  logic req_ready;
  nlu_table_req_t req;

  // one pulse per request, in request order, when its last entry is written
  logic done;

  // verilog_format: off
  modport seq(
      output req_valid,
      input req_ready,
      output req,
      input done
  );

  modport eval(
      input req_valid,
      output req_ready,
      input req,
      output done
  );
  // verilog_format: on
endinterface
