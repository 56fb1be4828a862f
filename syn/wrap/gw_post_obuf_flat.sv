module gw_post_obuf_flat
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    // quantized beat
    input logic beat_valid,
    input beat_tag_t beat_tag,
    input logic [LANES-1:0][ACT_W-1:0] y,
    // output buffer reads
    input logic obuf_req_valid,
    output logic obuf_req_ready,
    input logic [OBUF_AW-1:0] obuf_req_addr,
    output logic obuf_rsp_valid,
    output logic [WORD_W-1:0] obuf_rsp_data,
    // progress
    output logic pslot_released,
    output logic row_done
);

  gw_obuf_rd_if obuf ();

  assign obuf.req_valid = obuf_req_valid;
  assign obuf_req_ready = obuf.req_ready;
  assign obuf.req_addr  = obuf_req_addr;
  assign obuf_rsp_valid = obuf.rsp_valid;
  assign obuf_rsp_data  = obuf.rsp_data;

  gw_post_obuf u_obuf (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .beat_valid(beat_valid),
      .beat_tag(beat_tag),
      .y(y),
      .obuf(obuf.post),
      .pslot_released(pslot_released),
      .row_done(row_done)
  );

endmodule
