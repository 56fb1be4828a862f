interface gw_nlu_desc_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // accepted descriptors, in push order
  logic desc_valid;
  logic desc_ready;
  nlu_desc_t desc;

  // completion records, in push order
  logic done_valid;
  nlu_done_t done;

  // abort and sequencer state
  logic abort_req;
  logic draining;
  logic idle;

  // free-running cycle count
  logic [STAT_W-1:0] cycle;

  modport csr(
      output desc_valid,
      input desc_ready,
      output desc,
      input done_valid,
      input done,
      output abort_req,
      input draining,
      input idle,
      output cycle
  );

  modport seq(
      input desc_valid,
      output desc_ready,
      input desc,
      output done_valid,
      output done,
      input abort_req,
      output draining,
      output idle,
      input cycle
  );
endinterface
