package gw_nlu_pkg;
  import gw_pkg::*;

  // lanes are the byte positions of one 16-byte input beat
  localparam int NLU_LANES = 16;
  localparam int LANE_IDX_W = $clog2(NLU_LANES);

  // descriptor fields
  localparam int SCALE_M_W = 16;
  localparam int SCALE_K_W = 5;
  localparam int SCALE_K_MAX = 31;
  localparam int Q_W = 4;
  localparam int Q_MAX = 15;
  localparam int OUT_W = 16;
  localparam int SAT_COUNT_W = 12;

  // function table
  localparam int TABLE_ENTRIES = 256;
  localparam int TABLE_IDX_W = 8;
  localparam int TABLE_SETS = 4;
  localparam int TSET_W = $clog2(TABLE_SETS);

  // exponential: argument u in 5.31 fixed point, factors and products in 0.40, result in 0.36
  localparam int U_INT_W = 5;
  localparam int U_FRAC_W = 31;
  localparam int U_W = U_INT_W + U_FRAC_W;
  localparam int CHUNK1_W = 8;
  localparam int CHUNK2_W = 8;
  localparam int CHUNK3_W = 8;
  localparam int CHUNK4_W = 7;
  localparam int CHAIN_FRAC = 40;
  localparam int CHAIN_W = CHAIN_FRAC + 1;
  localparam int EXP_FRAC = 36;
  localparam int EXP_W = EXP_FRAC + 1;
  localparam int PRODUCT_W = 24;

  // softmax sums and reciprocals
  localparam int SUM_W = 55;
  localparam int MANT_W = 24;
  localparam int NORM_W = 6;
  localparam int NORM_MIN = 13;
  localparam int RECIP_W = 26;
  localparam int RECIP_SHIFT = 48;
  localparam int RATIO_GUARD = 2;
  localparam int RATIO_A_W = MANT_W + RATIO_GUARD;
  localparam int RATIO_SHIFT = RECIP_SHIFT + RATIO_GUARD;

  // fixed latency of gw_nlu_ratio, from in_valid to out_valid
  localparam int RATIO_STAGES = 5;

  // table entry: E for softmax, or the output code with its saturation flag
  localparam int ENTRY_W = EXP_W;
  localparam int ENTRY_SAT_BIT = OUT_W;

  // vector slots
  localparam int VSLOTS = 512;
  localparam int SLOT_W = $clog2(VSLOTS);
  localparam int VSLOT_SETS = 2;

  // output buffer: one run per slot, one slot per buffer bank that gw_dma addresses
  localparam int OSLOTS = OBUF_BANKS;
  localparam int OSLOT_W = $clog2(OSLOTS);
  localparam int OSLOT_WORDS = 2 ** OBUF_LAW;
  localparam int OSLOT_BYTES = OSLOT_WORDS * WORD_BYTES;

  typedef enum logic [1:0] {
    FUNC_SIGMOID   = 2'd0,
    FUNC_TANH      = 2'd1,
    FUNC_SOFTMAX_C = 2'd2,
    FUNC_SOFTMAX_S = 2'd3
  } nlu_func_e;

  typedef enum logic [1:0] {
    PASS_ELEM = 2'd0,
    PASS_MAX  = 2'd1,
    PASS_SUM  = 2'd2,
    PASS_OUT  = 2'd3
  } nlu_pass_e;

  // accepted descriptor, with its byte ranges worked out at push
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [TAG_W-1:0] tag;
    nlu_func_e func;
    logic out16;
    logic [Q_W-1:0] q;
    logic [ACT_W-1:0] zx;
    logic [OUT_W-1:0] zy;
    logic [SCALE_M_W-1:0] m;
    logic [SCALE_K_W-1:0] k;
    logic [ADDR_W-1:0] in_base;
    logic [ADDR_W-1:0] out_base;
    logic [ADDR_W-1:0] in_row_pitch;
    logic [ADDR_W-1:0] in_ch_pitch;
    logic [ADDR_W-1:0] out_row_pitch;
    logic [ADDR_W-1:0] out_ch_pitch;
    logic [MAP_W-1:0] width;
    logic [MAP_W-1:0] height;
    logic [CH_W-1:0] channels;
    logic [ADDR_W-1:0] in_last;
    logic [ADDR_W-1:0] out_last;
  } nlu_desc_t;

  // completion record handed to the register block
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    cause_e cause;
    logic [ADDR_W-1:0] err_addr;
    logic [STAT_W-1:0] saturated;
    logic [STAT_W-1:0] cycles;
  } nlu_done_t;

  // table fill request, one per descriptor
  typedef struct packed {
    nlu_func_e func;
    logic out16;
    logic [Q_W-1:0] q;
    logic [ACT_W-1:0] zx;
    logic [OUT_W-1:0] zy;
    logic [SCALE_M_W-1:0] m;
    logic [SCALE_K_W-1:0] k;
    logic [TSET_W-1:0] tset;
  } nlu_table_req_t;

  // datapath command, one per read request and in the same order
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    logic [TSET_W-1:0] tset;
    logic sset;
    logic per_lane;
    logic group_first;
    logic group_last;
    logic [SLOT_W-1:0] slot_base;
    logic [SLOT_W:0] slot_step;
    logic [SLOT_W:0] group_slots;
    logic [ROWS_W-1:0] rows;
    logic [ROW_BYTES_W-1:0] row_bytes;
    logic [OSLOT_W-1:0] oslot;
    logic out16;
    logic [Q_W-1:0] q;
    logic [OUT_W-1:0] zy;
  } nlu_cmd_t;

endpackage
