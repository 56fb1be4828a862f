module gw_nlu_out_buf_flat
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // output words
    input logic wr_valid,
    input logic [OSLOT_W-1:0] wr_bank,
    input logic [OBUF_LAW-1:0] wr_addr,
    input logic [WORD_W-1:0] wr_data,
    // output buffer reads
    input logic obuf_req_valid,
    output logic obuf_req_ready,
    input logic [OBUF_AW-1:0] obuf_req_addr,
    output logic obuf_rsp_valid,
    output logic [WORD_W-1:0] obuf_rsp_data
);

  gw_obuf_rd_if obuf ();

  assign obuf.req_valid = obuf_req_valid;
  assign obuf_req_ready = obuf.req_ready;
  assign obuf.req_addr  = obuf_req_addr;
  assign obuf_rsp_valid = obuf.rsp_valid;
  assign obuf_rsp_data  = obuf.rsp_data;

  gw_nlu_out_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_bank(wr_bank),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .obuf(obuf.post)
  );

endmodule
