package gw_dma_pkg;
  import gw_pkg::*;

  // beat geometry
  localparam int BEAT_BYTES = AXI_STRB_W;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int BEAT_AW = ADDR_W - LANE_W;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int BEATS_W = ROWS_W + ROW_BYTES_W - LANE_W + 1;
  localparam int WORD_LANE_W = $clog2(WORD_BYTES);
  localparam int COUNT_W = WORD_LANE_W + 1;

  // read side
  localparam int RD_LEN_W = $clog2(RD_BURST_BEATS + 1);
  localparam int RD_OUT_W = $clog2(RD_OUTSTANDING + 1);
  localparam int RD_TRACK_DEPTH = RD_OUTSTANDING + 2;
  localparam int RD_GEOM_DEPTH = RD_OUTSTANDING + 4;
  localparam int RD_WINDOW_BEATS = 3;
  localparam int RD_WINDOW_BYTES = RD_WINDOW_BEATS * BEAT_BYTES;
  localparam int RD_POS_W = $clog2(RD_WINDOW_BYTES);
  localparam int OFFSET_W = 8;

  // write side
  localparam int WR_LEN_W = $clog2(WR_BURST_BEATS + 1);
  localparam int WR_OUT_W = $clog2(WR_OUTSTANDING + 1);
  localparam int WR_DATA_DEPTH = 32;
  localparam int WR_WORD_DEPTH = 8;
  localparam int WR_PACK_BYTES = 2 * WORD_BYTES;
  localparam int WR_PACK_W = $clog2(WR_PACK_BYTES);
  localparam int WR_QUEUE_DEPTH = 16;

  // read burst record for the realigner
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [BEAT_AW-1:0] addr;
    logic req_last;
    logic marker;
  } rd_track_t;

  // request geometry for the word walker
  typedef struct packed {
    client_e client;
    logic [LAYER_W-1:0] layer;
    logic merged;
    logic [OFFSET_W-1:0] base;
    logic [ROW_BYTES_W-1:0] row_bytes;
    logic [ROWS_W-1:0] rows;
    logic [OFFSET_W-1:0] pitch;
    logic [STORE_AW-1:0] dest;
    logic [STORE_AW-1:0] store_step;
  } rd_geom_t;

  // one store word, or a drain to the end of a request
  typedef struct packed {
    client_e client;
    logic [LAYER_W-1:0] layer;
    logic [STORE_AW-1:0] addr;
    logic drain;
    logic [1:0] advance;
    logic [RD_POS_W-1:0] pos;
    logic [1:0] span;
    logic line_end;
    logic req_end;
  } rd_word_t;

  // R beat, or the end of a request cut short by a squash
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic err;
    logic req_last;
    logic marker;
  } rd_token_t;

  typedef struct packed {
    logic [STORE_AW-1:0] addr;
    logic [WORD_W-1:0] data;
    logic line_end;
    logic req_end;
    logic [LAYER_W-1:0] layer;
    logic err;
  } fill_word_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    axi_resp_e resp;
    logic [ADDR_W-1:0] addr;
  } dma_err_t;

  // write request as dispatched
  typedef struct packed {
    wr_req_t req;
    logic merged;
    logic across;
    logic skip;
  } wr_job_t;

  // span of beats written by one row, or by all rows of a merged request
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [BEAT_AW-1:0] addr;
    logic [BEATS_W-1:0] beats;
    logic [LANE_W-1:0] first_lane;
    logic [LANE_W-1:0] end_lane;
    logic req_last;
    logic marker;
  } wr_range_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [BEAT_AW-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic req_last;
    logic marker;
  } wr_burst_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [LANE_W-1:0] lo;
    logic [LANE_W-1:0] hi;
    logic last;
  } wr_beat_cmd_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wr_beat_t;

  typedef struct packed {
    logic [WORD_W-1:0]  data;
    logic [COUNT_W-1:0] count;
  } wr_word_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic req_last;
  } wr_tag_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [BEAT_AW-1:0] addr;
    logic req_last;
    logic issued;
  } wr_resp_t;

endpackage
