module gw_wgt_flat
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // weight fill
    input logic fill_valid,
    output logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,
    input logic fill_line_end,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,
    input logic fill_err,
    // multiples seen by the array
    input logic mult_valid,
    input beat_tag_t mult_tag,
    // stationary sets
    output logic [1:0][LANES-1:0][TERMS-1:0][CODE_W-1:0] wset_code,
    // sequencer control
    output logic block_loaded,
    output logic block_bad,
    output logic [LAYER_W-1:0] block_layer,
    input logic flush
);

  gw_fill_if fill ();
  gw_mult_if mult_bus ();
  gw_wset_if wset ();
  gw_wgt_ctl_if ctl ();

  // fill
  assign fill.valid = fill_valid;
  assign fill_ready = fill.ready;
  assign fill.addr = fill_addr;
  assign fill.data = fill_data;
  assign fill.line_end = fill_line_end;
  assign fill.req_end = fill_req_end;
  assign fill.layer = fill_layer;
  assign fill.err = fill_err;

  // multiples, monitored for valid and tag only
  assign mult_bus.valid = mult_valid;
  assign mult_bus.mult = '0;
  assign mult_bus.tag = mult_tag;

  assign wset_code = wset.code;

  // control
  assign block_loaded = ctl.block_loaded;
  assign block_bad = ctl.block_bad;
  assign block_layer = ctl.block_layer;
  assign ctl.flush = flush;

  gw_wgt u_wgt (
      .clk  (clk),
      .rst_n(rst_n),
      .fill (fill.sink),
      .mult (mult_bus.monitor),
      .wset (wset.wgt),
      .ctl  (ctl.wgt)
  );

endmodule
