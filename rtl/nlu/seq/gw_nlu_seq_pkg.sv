package gw_nlu_seq_pkg;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // descriptors held at once, told apart by the low bits of their layer number
  localparam int NLU_PLANS = 4;
  localparam int NLU_PLAN_W = $clog2(NLU_PLANS);

  // cycles that gw_dma and the request queues stay idle before a drain ends
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // commands issued and not yet retired
  localparam int RETIRE_DEPTH = 32;
  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);

  // write requests accepted and not yet acknowledged
  localparam int WDONE_DEPTH = 16;
  localparam int WRITE_COUNT_W = $clog2(RETIRE_DEPTH + WDONE_DEPTH + 1);

  // a command never holds more than one output slot of data
  localparam int PIECE_BYTES = OSLOT_BYTES;
  localparam int PIECE_W = $clog2(PIECE_BYTES + 1);
  localparam int WPR_W = $clog2(OSLOT_WORDS + 1);

  // softmax groups, and the input of one group at 16-bit output
  localparam int GROUP_CHANS = VSLOTS;
`ifdef GW_NLU_GROUP_BYTES_WIDE
  localparam int GROUP_BYTES_WIDE = `GW_NLU_GROUP_BYTES_WIDE;
`else
  localparam int GROUP_BYTES_WIDE = 8192;
`endif

  // element counts: a run covers at most the whole tensor
  localparam int RUN_W = $clog2(CH_MAX) + 2 * $clog2(MAP_MAX) + 1;
  localparam int COUNT_W = CH_W + 1;

  typedef enum logic [1:0] {
    WALK_RUN   = 2'd0,
    WALK_PLANE = 2'd1,
    WALK_ROWS  = 2'd2
  } walk_mode_e;

  // geometry of one softmax group, or the whole tensor for an element walk
  typedef struct packed {
    logic [ADDR_W-1:0] in_offset;
    logic [ADDR_W-1:0] out_offset;
    logic [MAP_W:0] rows;
    logic [COUNT_W-1:0] chans;
    logic [SLOT_W:0] slots;
    logic sset;
  } group_t;

  // one command with its read and, for ELEM and OUT, its write
  typedef struct packed {
    logic [NLU_PLAN_W-1:0] plan;
    logic has_write;
    rd_req_t rd;
    nlu_cmd_t cmd;
    wr_req_t wr;
  } issue_t;

  // a command waiting for its retirement
  typedef struct packed {
    logic [NLU_PLAN_W-1:0] plan;
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    logic has_write;
    logic [OSLOT_W-1:0] oslot;
  } pending_t;

  // closed byte ranges meet
  function automatic logic ranges_meet(logic [ADDR_W-1:0] a_first, logic [ADDR_W-1:0] a_last,
                                       logic [ADDR_W-1:0] b_first, logic [ADDR_W-1:0] b_last);
    return (a_first <= b_last) && (b_first <= a_last);
  endfunction

  // rows of a command: whole output slot words divided by the words of one row
  function automatic logic [WPR_W-1:0] rows_per_slot(logic [WPR_W-1:0] row_words);
    logic [WPR_W-1:0] rows;
    rows = '0;
    for (int n = 1; n <= OSLOT_WORDS; n++) begin
      if (row_words == WPR_W'(n)) begin
        rows = WPR_W'(OSLOT_WORDS / n);
      end
    end
    return rows;
  endfunction

  // softmax band rows: pixel slots divided by the row rounded up to whole lane groups
  function automatic logic [MAP_W:0] band_rows(logic [MAP_W-LANE_IDX_W:0] row_groups);
    logic [MAP_W:0] rows;
    rows = '0;
    for (int n = 1; n <= VSLOTS / NLU_LANES; n++) begin
      if (row_groups == (MAP_W - LANE_IDX_W + 1)'(n)) begin
        rows = (MAP_W + 1)'(VSLOTS / NLU_LANES / n);
      end
    end
    return rows;
  endfunction

endpackage
