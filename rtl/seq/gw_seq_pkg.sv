package gw_seq_pkg;
  import gw_pkg::*;

  // layer plans in flight, indexed by the low bits of the layer number
  localparam int PLANS = 4;
  localparam int PLAN_W = $clog2(PLANS);

  // wrapping sequence counters
  localparam int COUNT_W = 16;

  // read clients (act, weight, param)
  localparam int CLIENTS = 3;

  // plan field widths
  localparam int LINE_WORDS_W = 5;
  localparam int GROUP_W = 7;
  localparam int RUN_W = 6;
  localparam int SLOT_ROWS_W = OBUF_LAW;
  localparam int SIGNED_ROW_W = MAP_W + 2;

  // tracking depths
  localparam int SEG_INFLIGHT = 16;
  localparam int SEG_COUNT_W = $clog2(SEG_INFLIGHT + 1);
  localparam int OUT_SLOTS = 8;
  localparam int OUT_SLOT_W = $clog2(OUT_SLOTS);
  localparam int MILESTONES = 16;
  localparam int BLOCKS_AHEAD = (WGT_WORDS / WGT_BLOCK_WORDS < 16) ? WGT_WORDS / WGT_BLOCK_WORDS : 16;
  localparam int MAX_GROUPS = GROUPS_MAX;
  localparam int WM_GROUP_W = $clog2(MAX_GROUPS);

  // quiet cycles after the last beat before the compute pipeline counts as empty
  localparam int PIPE_QUIET = 64;
  localparam int QUIET_W = $clog2(PIPE_QUIET + 1);

  // request sizes
  localparam int WGT_BLOCK_BYTES = WGT_BLOCK_WORDS * WORD_BYTES;
  localparam int PARAM_GROUP_BYTES = PARAM_GROUP_WORDS * WORD_BYTES;
  // a run fits one read burst at any byte offset
  localparam int RUN_BYTES_MAX = RD_BURST_BEATS * AXI_STRB_W - (AXI_STRB_W - 1);
  localparam int SLOT_BYTES_MIN = 512;

  // channels per chunk
  localparam int CHUNK_3X3 = SLOTS;
  localparam int CHUNK_1X1 = SLOTS * TAPS;
  localparam int CHUNK_DW = LANES;

  // one planned layer, fixed from planning to completion
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    kernel_e kernel;
    logic stride2;
    logic pool;
    logic pad_top;
    logic pad_left;
    logic [ACT_W-1:0] zx;
    logic [ADDR_W-1:0] in_base;
    logic [ADDR_W-1:0] in_ch_pitch;
    logic [ADDR_W-1:0] out_base;
    logic [ADDR_W-1:0] out_row_pitch;
    logic [ADDR_W-1:0] out_ch_pitch;
    logic [ADDR_W-1:0] wgt_base;
    logic [ADDR_W-1:0] param_base;
    logic [MAP_W-1:0] in_width;
    logic [MAP_W-1:0] in_height;
    logic [CH_W-1:0] in_channels;
    logic [MAP_W-1:0] calc_width;
    logic [MAP_W-1:0] calc_height;
    logic [MAP_W-1:0] out_width;
    logic [LINE_WORDS_W-1:0] line_words;
    logic [LINE_WORDS_W-1:0] out_words;
    logic [GROUP_W-1:0] groups;
    logic [MAP_W-1:0] band_rows;
    logic [CH_W-1:0] block_chans;
    logic [ACT_AW-1:0] chan_stride;
    logic [ACT_AW:0] tile_words;
    logic [SLOT_ROWS_W-1:0] slot_rows;
    logic [OBUF_LAW:0] slot_words;
    logic [RUN_W-1:0] first_run;
    logic [RUN_W-1:0] run_rows;
    logic [ACT_AW-1:0] first_run_words;
    logic [ACT_AW-1:0] run_words;
    logic [ADDR_W-1:0] line_pitch;
    logic [ADDR_W-1:0] band_pitch;
    logic [ADDR_W-1:0] block_pitch;
    logic [ADDR_W-1:0] first_run_pitch;
    logic [ADDR_W-1:0] run_pitch;
    logic [ADDR_W-1:0] band_out_pitch;
    logic [ADDR_W-1:0] slot_pitch;
  } plan_t;

  // planner steps
  typedef enum logic [5:0] {
    P_IDLE,
    P_BASIC,
    P_START,
    P_MUL,
    P_Q,
    P_HQ,
    P_ROW_TRY,
    P_ROW_CHECK,
    P_ROW_FIT,
    P_CS,
    P_UNIT,
    P_K_TRY,
    P_K_CHECK,
    P_K_FIT,
    P_K_MUL,
    P_TS,
    P_BAND,
    P_BLOCK,
    P_RUN_TRY,
    P_RUN_CHECK,
    P_FIRST,
    P_RUN,
    P_RUN_WORDS,
    P_BYTES_TRY,
    P_BYTES_CHECK,
    P_BYTES_DONE,
    P_SLOT_TRY,
    P_SLOT_CHECK,
    P_COUNT_TRY,
    P_COUNT_CHECK,
    P_EVEN_START,
    P_EVEN_TRY,
    P_EVEN_CHECK,
    P_EVEN_DONE,
    P_SLOT_WORDS,
    P_BAND_OUT,
    P_SLOT,
    P_EARLY,
    P_HAZARD,
    P_WRITE
  } plan_state_e;

  // search registers of the planner
  localparam int PLAN_WIDE_W = 32;
  localparam int PLAN_BIT_W = 4;

  // input channels of a reader written by one older layer, and the group offset into its output
  localparam int OFFSET_W = CH_W - GROUP_SHIFT + 1;

  typedef struct packed {
    logic on;
    logic [CH_W-1:0] lo;
    logic [CH_W-1:0] hi;
    logic [OFFSET_W-1:0] offset;
  } slice_t;

  // channels per chunk of a kernel
  function automatic logic [CHUNK_CH_W-1:0] chunk_chans(kernel_e kernel);
    case (kernel)
      KERNEL_1X1: return CHUNK_CH_W'(CHUNK_1X1);
      KERNEL_DW3X3: return CHUNK_CH_W'(CHUNK_DW);
      default: return CHUNK_CH_W'(CHUNK_3X3);
    endcase
  endfunction

  // a - b >= 0 on wrapping counters
  function automatic logic count_ge(logic [COUNT_W-1:0] a, logic [COUNT_W-1:0] b);
    logic [COUNT_W-1:0] diff;
    diff = a - b;
    return !diff[COUNT_W-1];
  endfunction

endpackage
