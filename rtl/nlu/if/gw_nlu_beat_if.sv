interface gw_nlu_beat_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // looked-up lanes, in command order, never back-pressured
  logic valid;
  logic [LAYER_W-1:0] layer;
  nlu_pass_e pass;
  logic [NLU_LANES-1:0] lane_valid;
  logic [NLU_LANES-1:0][ENTRY_W-1:0] entry;
  logic [NLU_LANES-1:0][NORM_W-1:0] norm;
  logic [NLU_LANES-1:0][RECIP_W-1:0] recip;
  logic row_last;
  logic cmd_last;
  logic [OSLOT_W-1:0] oslot;
  logic out16;
  logic [Q_W-1:0] q;
  logic [OUT_W-1:0] zy;

  modport source(
      output valid,
      output layer,
      output pass,
      output lane_valid,
      output entry,
      output norm,
      output recip,
      output row_last,
      output cmd_last,
      output oslot,
      output out16,
      output q,
      output zy
  );

  modport sink(
      input valid,
      input layer,
      input pass,
      input lane_valid,
      input entry,
      input norm,
      input recip,
      input row_last,
      input cmd_last,
      input oslot,
      input out16,
      input q,
      input zy
  );
endinterface
