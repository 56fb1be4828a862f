package gw_nlu_reduce_pkg;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // slot stores: slot j in bank j mod 16, one word per set and row
  localparam int BANKS = NLU_LANES;
  localparam int BANK_DEPTH = VSLOT_SETS * VSLOTS / BANKS;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ROW_AW = SLOT_W - LANE_IDX_W;
  localparam int BANK_ROWS = VSLOTS / BANKS;
  localparam int RECIP_ENTRY_W = NORM_W + RECIP_W;

  // lane trees, and the sum increment after the last level
  localparam int TREE_LEVELS = LANE_IDX_W;
  localparam int INC_W = ENTRY_W + TREE_LEVELS;

  // The sum add is split so that each half closes its loop in one cycle.
  localparam int SUM_LOW_W = 28;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;

  // the smallest code, so that an unwritten maximum loses every compare
  localparam logic [ACT_W-1:0] MAX_EMPTY = 8'h80;

  // beat fields carried down the pipeline
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    logic [TSET_W-1:0] tset;
    logic sset;
    logic per_lane;
    logic group_last;
    logic [SLOT_W:0] group_slots;
    logic [SLOT_W-1:0] slot;
    logic [NLU_LANES-1:0] lane_valid;
    logic row_last;
    logic cmd_last;
    logic [OSLOT_W-1:0] oslot;
    logic out16;
    logic [Q_W-1:0] q;
    logic [OUT_W-1:0] zy;
  } reduce_info_t;

  // fields of a SUM beat in the lane tree
  typedef struct packed {
    logic per_lane;
    logic [NLU_LANES-1:0] lane_valid;
    logic set;
    logic [SLOT_W-1:0] slot;
    logic stream;
    logic [SLOT_W:0] group_slots;
  } sum_info_t;

  function automatic logic [BANK_AW-1:0] bank_addr(logic set, logic [ROW_AW-1:0] row);
    return {set, row};
  endfunction

  function automatic logic [ACT_W-1:0] code_max(logic [ACT_W-1:0] a, logic [ACT_W-1:0] b);
    return ($signed(a) > $signed(b)) ? a : b;
  endfunction
endpackage
