package gw_act_buf_pkg;
  import gw_pkg::*;

  // line readers
  localparam int KROWS = 3;
  localparam int KCOLS = 3;
  localparam int READERS = (LANES * KROWS > TERMS) ? LANES * KROWS : TERMS;

  // word ring shared by every reader
  localparam int RING_WORDS = 3;
  localparam int POS_W = $clog2(RING_WORDS);
  localparam int RING_COUNT_W = $clog2(RING_WORDS + 1);

  // banks
  localparam int BANK_W = $clog2(ACT_BANKS);
  localparam int BANK_WORDS = ACT_WORDS / ACT_BANKS;
  localparam int BANK_AW = $clog2(BANK_WORDS);

  // column and word coordinates
  localparam int OFF_W = $clog2(WORD_BYTES);
  localparam int LINE_WORDS_MAX = MAP_MAX / WORD_BYTES;
  localparam int COL_W = $clog2(LINE_WORDS_MAX) + 1;
  localparam int XCOL_W = MAP_W + 2;

  localparam int SEG_Q_DEPTH = 4;

  // segment as handed from the planner to the beat walker
  typedef struct packed {
    logic one_by_one;
    logic stride2;
    logic pad_left;
    logic [MAP_W-1:0] in_width;
    logic [MAP_W-1:0] out_width;
    logic [READERS-1:0] active;
    logic [COL_W-1:0] last_word;
    beat_tag_t tag;
  } walk_t;

  // request from one reader to the banks
  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [BANK_AW-1:0] row;
    logic [POS_W-1:0]   pos;
  } bank_req_t;

  function automatic logic [POS_W-1:0] pos_inc(logic [POS_W-1:0] pos);
    return (pos == POS_W'(RING_WORDS - 1)) ? '0 : pos + 1'b1;
  endfunction

  // the bank is a weighted sum of the address digits, not the low bits, because lines sit at
  // a fixed word pitch and low-bit banking would put every reader of a column in one bank
  // whenever that pitch is a multiple of eight words
  function automatic logic [BANK_W-1:0] bank_of(logic [ACT_AW-1:0] addr);
    logic [BANK_W-1:0] sum;
    logic [BANK_W-1:0] digit;
    sum = '0;
    for (int i = 0; i * BANK_W < ACT_AW; i++) begin
      digit = '0;
      for (int b = 0; b < BANK_W; b++) begin
        if (i * BANK_W + b < ACT_AW) begin
          digit[b] = addr[i*BANK_W+b];
        end
      end
      case (i)
        2: sum = sum + (digit << 1);
        3: sum = sum + digit + (digit << 1);
        default: sum = sum + digit;
      endcase
    end
    return sum;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // low digits only pick the bank
  function automatic logic [BANK_AW-1:0] row_of(logic [ACT_AW-1:0] addr);
    return addr[ACT_AW-1:BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
