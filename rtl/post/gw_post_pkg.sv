package gw_post_pkg;
  import gw_pkg::*;

  localparam int SHIFT_W = 5;
  localparam int EXP_W = 5;
  localparam int RECORDS_PER_WORD = WORD_BYTES / PARAM_BYTES;
  localparam int GROUP_AW = $clog2(PARAM_GROUP_WORDS);

  // requant widths
  localparam int SUM_W = ACC_W + 1;
  localparam int WINDOW_W = 10;
  localparam int VALUE_W = WINDOW_W + 1;

  // transposer
  localparam int BYTE_AW = $clog2(WORD_BYTES);

  typedef struct packed {
    logic enable;
    logic sign;
    logic [EXP_W-1:0] exp;
  } scale_t;

  // record fields that the datapath uses
  typedef struct packed {
    logic [BIAS_W-1:0] bias;
    logic [SHIFT_W-1:0] shift;
    scale_t [SCALE_TERMS-1:0] scale;
    logic [ACT_W-1:0] zy;
    logic [ACT_W-1:0] clamp_lo;
    logic [ACT_W-1:0] clamp_hi;
  } rec_t;

  typedef rec_t [LANES-1:0] group_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved fields are checked by param_legal and not stored
  function automatic rec_t to_rec(param_t param);
    rec_t rec;
    rec.bias  = param.bias;
    rec.shift = param.shift;
    for (int t = 0; t < SCALE_TERMS; t++) begin
      rec.scale[t].enable = param.scale[t].enable;
      rec.scale[t].sign = param.scale[t].sign;
      rec.scale[t].exp = param.scale[t].exp;
    end
    rec.zy = param.zy;
    rec.clamp_lo = param.clamp_lo;
    rec.clamp_hi = param.clamp_hi;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
