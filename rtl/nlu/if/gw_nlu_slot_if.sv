interface gw_nlu_slot_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // beats from the table front end to the slot stages
  logic valid;

  modport table_side(output valid);
  modport reduce_side(input valid);
endinterface
