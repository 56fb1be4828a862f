package gw_pkg;

  // array shape
`ifdef GW_LANES
  localparam int LANES = `GW_LANES;
`else
  localparam int LANES = 16;
`endif
  localparam int SLOTS = 4;
  localparam int TAPS = 9;
  localparam int TERMS = SLOTS * TAPS;
  localparam int GENS = LANES * TAPS;
  localparam int MULTIPLES = 4;

  // an output-channel group is one channel per lane, and a layer has at most 64 groups
  localparam int GROUP_SHIFT = $clog2(LANES);
  localparam int GROUPS_MAX = 64;

  // arithmetic widths
  localparam int ACT_W = 8;
  localparam int DIFF_W = 9;
  localparam int MULT_W = 12;
  localparam int CODE_W = 16;
  localparam int ACC_W = 32;
  localparam int BIAS_W = 24;
  localparam int REQ_W = 56;
  localparam int SCALE_TERMS = 4;
  localparam int SCALE_EXP_MAX = 23;
  localparam int STAT_W = 32;

  // bus widths
  localparam int ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // DMA limits
  localparam int RD_OUTSTANDING = 16;
  localparam int WR_OUTSTANDING = 8;
  localparam int RD_BURST_BEATS = 32;
  localparam int WR_BURST_BEATS = 64;
  localparam int PAGE_BYTES = 4096;

  // local store words are 32 bytes
  localparam int WORD_BYTES = 32;
  localparam int WORD_W = WORD_BYTES * 8;
  localparam int STORE_AW = 12;

  // activation line store
`ifdef GW_ACT_WORDS
  localparam int ACT_WORDS = `GW_ACT_WORDS;
`else
  localparam int ACT_WORDS = 4096;
`endif
  localparam int ACT_AW = $clog2(ACT_WORDS);
  localparam int ACT_BANKS = 8;
  localparam int TILE_WORDS_MAX = ACT_WORDS / 2;

  // weight ring
`ifdef GW_WGT_WORDS
  localparam int WGT_WORDS = `GW_WGT_WORDS;
`else
  localparam int WGT_WORDS = 1024;
`endif
  localparam int WGT_AW = $clog2(WGT_WORDS);
  localparam int WGT_BLOCK_WORDS = LANES * TERMS * (CODE_W / 8) / WORD_BYTES;
  localparam int WGT_DW_BLOCK_BYTES = LANES * TAPS * (CODE_W / 8);
  localparam int WGT_DW_BLOCK_WORDS = (WGT_DW_BLOCK_BYTES + WORD_BYTES - 1) / WORD_BYTES;
  localparam int WGT_SETS = 2;

  // output buffer
`ifdef GW_OBUF_WORDS
  localparam int OBUF_WORDS = `GW_OBUF_WORDS;
`else
  localparam int OBUF_WORDS = 1024;
`endif
  localparam int OBUF_AW = $clog2(OBUF_WORDS);
  localparam int OBUF_BANKS = LANES;
  localparam int OBUF_BANK_WORDS = OBUF_WORDS / OBUF_BANKS;
  localparam int OBUF_LAW = $clog2(OBUF_BANK_WORDS);

  // accumulator store
`ifdef GW_ACC_PIXELS
  localparam int ACC_PIXELS = `GW_ACC_PIXELS;
`else
  localparam int ACC_PIXELS = 1024;
`endif
  localparam int PIX_W = $clog2(ACC_PIXELS);

  // parameter records
  localparam int PARAM_BYTES = 16;
  localparam int PARAM_W = PARAM_BYTES * 8;
  localparam int PARAM_GROUP_WORDS = LANES * PARAM_BYTES / WORD_BYTES;
  localparam int PSLOTS = 8;
  localparam int PSLOT_W = $clog2(PSLOTS);

  // descriptors and layers
  localparam int QUEUE_DEPTH = 8;
  localparam int LAYER_W = $clog2(QUEUE_DEPTH);
  localparam int MAP_W = 10;
  localparam int MAP_MAX = 512;
  localparam int CH_W = 11;
  localparam int CH_MAX = 1024;
  localparam int OUT_CH_MAX = (GROUPS_MAX * LANES < CH_MAX) ? GROUPS_MAX * LANES : CH_MAX;
  localparam int TAG_W = 16;
  localparam int ROWS_W = 10;
  localparam int ROW_BYTES_W = 16;
  localparam int CHUNK_CH_W = 6;
  localparam int OUT_CH_W = $clog2(LANES) + 1;

  typedef enum logic [1:0] {
    KERNEL_3X3   = 2'd0,
    KERNEL_1X1   = 2'd1,
    KERNEL_DW3X3 = 2'd2
  } kernel_e;

  typedef enum logic [3:0] {
    CAUSE_OK = 4'd0,
    CAUSE_WEIGHT_CODE = 4'd1,
    CAUSE_PARAM = 4'd2,
    CAUSE_SLVERR = 4'd3,
    CAUSE_DECERR = 4'd4,
    CAUSE_ABORT = 4'd5,
    CAUSE_CANCELLED = 4'd6
  } cause_e;

  typedef enum logic [1:0] {
    CLIENT_ACT   = 2'd0,
    CLIENT_WGT   = 2'd1,
    CLIENT_PARAM = 2'd2
  } client_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // accepted descriptor, with the output shape worked out at push
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [TAG_W-1:0] tag;
    logic [ADDR_W-1:0] in_base;
    logic [ADDR_W-1:0] out_base;
    logic [ADDR_W-1:0] wgt_base;
    logic [ADDR_W-1:0] param_base;
    logic [ADDR_W-1:0] in_row_pitch;
    logic [ADDR_W-1:0] in_ch_pitch;
    logic [ADDR_W-1:0] out_row_pitch;
    logic [ADDR_W-1:0] out_ch_pitch;
    logic [MAP_W-1:0] in_width;
    logic [MAP_W-1:0] in_height;
    logic [CH_W-1:0] in_channels;
    logic [CH_W-1:0] out_channels;
    kernel_e kernel;
    logic stride2;
    logic pool;
    logic pad_top;
    logic pad_bottom;
    logic pad_left;
    logic pad_right;
    logic [ACT_W-1:0] zx;
    logic [MAP_W-1:0] conv_width;
    logic [MAP_W-1:0] conv_height;
    logic [MAP_W-1:0] out_width;
    logic [MAP_W-1:0] out_height;
  } desc_t;

  // completion record handed to the register block
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    cause_e cause;
    logic [ADDR_W-1:0] err_addr;
    logic [STAT_W-1:0] saturated;
    logic [STAT_W-1:0] active_cycles;
    logic [STAT_W-1:0] busy_cycles;
    logic [STAT_W-1:0] first_beat;
    logic [STAT_W-1:0] last_beat;
  } done_t;

  // 2D read request
  typedef struct packed {
    client_e client;
    logic [LAYER_W-1:0] layer;
    logic [ADDR_W-1:0] base;
    logic [ROW_BYTES_W-1:0] row_bytes;
    logic [ROWS_W-1:0] rows;
    logic [ADDR_W-1:0] pitch;
    logic [STORE_AW-1:0] dest;
    logic [STORE_AW-1:0] store_step;
  } rd_req_t;

  // 2D write request, sourced from the output buffer
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ADDR_W-1:0] base;
    logic [ROW_BYTES_W-1:0] row_bytes;
    logic [ROWS_W-1:0] rows;
    logic [ADDR_W-1:0] pitch;
    logic [OBUF_AW-1:0] src;
  } wr_req_t;

  // per-beat tag, carried from the issue point to gw_post
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic dw;
    logic [ACT_W-1:0] zx;
    logic wset;
    logic chunk_first;
    logic first_pass;
    logic last_pass;
    logic [PIX_W-1:0] pixel;
    logic [PSLOT_W-1:0] pslot;
    logic pslot_end;
    logic [OBUF_LAW-1:0] out_addr;
    logic [MAP_W-1:0] out_col;
    logic [OUT_CH_W-1:0] out_chans;
    logic pool;
    logic pool_row_odd;
    logic row_end;
    logic slot_end;
  } beat_tag_t;

  // one output row of beats for gw_act_buf
  typedef struct packed {
    kernel_e kernel;
    logic stride2;
    logic [2:0][ACT_AW-1:0] row_addr;
    logic [2:0] row_pad;
    logic [ACT_AW-1:0] chan_stride;
    logic [CHUNK_CH_W-1:0] chan_count;
    logic [MAP_W-1:0] in_width;
    logic pad_left;
    logic [MAP_W-1:0] out_width;
    beat_tag_t tag;
  } seg_t;

  // weight code fields
  localparam int TERM_W = 8;
  localparam int TERM_MAG_W = 3;
  localparam int TERM_EXP_W = 3;
  localparam int TERM_EXP_MAX = 4;

  typedef struct packed {
    logic sign;
    logic reserved;
    logic [TERM_MAG_W-1:0] mag;
    logic [TERM_EXP_W-1:0] exp;
  } wterm_t;

  function automatic logic term_legal(wterm_t term);
    logic mag_ok;
    mag_ok = (term.mag == '0) || term.mag[0];
    return mag_ok && !term.reserved && (term.exp <= TERM_EXP_W'(TERM_EXP_MAX));
  endfunction

  function automatic logic code_legal(logic [CODE_W-1:0] code);
    return term_legal(wterm_t'(code[TERM_W-1:0])) && term_legal(wterm_t'(code[CODE_W-1:TERM_W]));
  endfunction

  // parameter record fields
  localparam int SCALE_EXP_W = 5;
  localparam int PARAM_SHIFT_W = 5;
  localparam int PARAM_SHIFT_RESERVED_W = ACT_W - PARAM_SHIFT_W;

  typedef struct packed {
    logic enable;
    logic sign;
    logic reserved;
    logic [SCALE_EXP_W-1:0] exp;
  } sterm_t;

  typedef struct packed {
    logic [39:0] reserved;
    logic [ACT_W-1:0] clamp_hi;
    logic [ACT_W-1:0] clamp_lo;
    logic [ACT_W-1:0] zy;
    sterm_t [SCALE_TERMS-1:0] scale;
    logic [PARAM_SHIFT_RESERVED_W-1:0] shift_reserved;
    logic [PARAM_SHIFT_W-1:0] shift;
    logic [BIAS_W-1:0] bias;
  } param_t;

  function automatic logic param_legal(param_t param);
    logic ok;
    ok = (param.reserved == '0) && (param.shift_reserved == '0) &&
        ($signed(param.clamp_lo) <= $signed(param.clamp_hi));
    for (int t = 0; t < SCALE_TERMS; t++) begin
      ok &= !param.scale[t].reserved && (param.scale[t].exp <= SCALE_EXP_W'(SCALE_EXP_MAX));
    end
    return ok;
  endfunction

endpackage
