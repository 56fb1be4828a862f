interface gw_nlu_twrite_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // entry writes of a table fill
  logic valid;
  logic [TSET_W-1:0] tset;
  logic [TABLE_IDX_W-1:0] index;
  logic [ENTRY_W-1:0] entry;

  // a set is ready from its last entry write until the next fill request for it
  logic [TABLE_SETS-1:0] set_ready;

  // verilog_format: off
  modport eval(
      output valid,
      output tset,
      output index,
      output entry,
      output set_ready
  );

  modport store(
      input valid,
      input tset,
      input index,
      input entry,
      input set_ready
  );
  // verilog_format: on
endinterface
