interface gw_nlu_slot_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // input beats, cut from fill words under the command stream
  logic valid;
  logic ready;
  logic [LAYER_W-1:0] layer;
  nlu_pass_e pass;
  logic [TSET_W-1:0] tset;
  logic sset;
  logic per_lane;
  logic group_start;
  logic group_last;
  logic [SLOT_W:0] group_slots;
  logic [SLOT_W-1:0] slot;
  logic [NLU_LANES-1:0] lane_valid;
  logic [NLU_LANES-1:0][ACT_W-1:0] code;
  logic row_last;
  logic cmd_last;
  logic [OSLOT_W-1:0] oslot;
  logic out16;
  logic [Q_W-1:0] q;
  logic [OUT_W-1:0] zy;

  // table read ports, one per lane, entry one cycle after the index
  logic lookup_valid;
  logic [TSET_W-1:0] lookup_tset;
  logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] lookup_index;
  logic [NLU_LANES-1:0][ENTRY_W-1:0] lookup_entry;
  logic [TABLE_SETS-1:0] set_ready;

  modport table_side(
      output valid,
      input ready,
      output layer,
      output pass,
      output tset,
      output sset,
      output per_lane,
      output group_start,
      output group_last,
      output group_slots,
      output slot,
      output lane_valid,
      output code,
      output row_last,
      output cmd_last,
      output oslot,
      output out16,
      output q,
      output zy,
      input lookup_valid,
      input lookup_tset,
      input lookup_index,
      output lookup_entry,
      output set_ready
  );

  modport reduce_side(
      input valid,
      output ready,
      input layer,
      input pass,
      input tset,
      input sset,
      input per_lane,
      input group_start,
      input group_last,
      input group_slots,
      input slot,
      input lane_valid,
      input code,
      input row_last,
      input cmd_last,
      input oslot,
      input out16,
      input q,
      input zy,
      output lookup_valid,
      output lookup_tset,
      output lookup_index,
      input lookup_entry,
      input set_ready
  );
endinterface
