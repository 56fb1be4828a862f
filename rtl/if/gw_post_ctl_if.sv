interface gw_post_ctl_if;
  import gw_pkg::*;

  // one pulse per parameter group received, in fill order
  logic pslot_loaded;
  logic [LANES-1:0] pslot_bad;
  logic [LAYER_W-1:0] pslot_layer;

  // one pulse per beat tagged pslot_end, after its outputs are in the buffer
  logic pslot_released;

  // one pulse per finished output row, after its last word is in the buffer
  logic row_done;

  // saturated outputs of one beat
  logic sat_valid;
  logic [LAYER_W-1:0] sat_layer;
  logic [OUT_CH_W-1:0] sat_count;

  logic flush;

  modport seq(
      input pslot_loaded,
      input pslot_bad,
      input pslot_layer,
      input pslot_released,
      input row_done,
      input sat_valid,
      input sat_layer,
      input sat_count,
      output flush
  );

  modport post(
      output pslot_loaded,
      output pslot_bad,
      output pslot_layer,
      output pslot_released,
      output row_done,
      output sat_valid,
      output sat_layer,
      output sat_count,
      input flush
  );
endinterface
