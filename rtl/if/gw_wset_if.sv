interface gw_wset_if;
  import gw_pkg::*;

  // both stationary sets, selected per beat by tag.wset
  logic [WGT_SETS-1:0][LANES-1:0][TERMS-1:0][CODE_W-1:0] code;

  modport wgt(output code);
  modport pe(input code);
endinterface
