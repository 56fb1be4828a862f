module gw_post_params_flat
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    // parameter fill
    input logic fill_valid,
    output logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,
    input logic fill_line_end,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,
    input logic fill_err,
    // parameter slots
    output group_t [PSLOTS-1:0] groups,
    output logic pslot_loaded,
    output logic [LANES-1:0] pslot_bad,
    output logic [LAYER_W-1:0] pslot_layer
);

  gw_fill_if fill ();

  assign fill.valid = fill_valid;
  assign fill_ready = fill.ready;
  assign fill.addr = fill_addr;
  assign fill.data = fill_data;
  assign fill.line_end = fill_line_end;
  assign fill.req_end = fill_req_end;
  assign fill.layer = fill_layer;
  assign fill.err = fill_err;

  gw_post_params u_params (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .fill(fill.sink),
      .groups(groups),
      .pslot_loaded(pslot_loaded),
      .pslot_bad(pslot_bad),
      .pslot_layer(pslot_layer)
  );

endmodule
