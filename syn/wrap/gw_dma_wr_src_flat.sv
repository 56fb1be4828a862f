module gw_dma_wr_src_flat
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // write jobs
    input logic job_valid,
    output logic job_ready,
    input wr_job_t job,
    // output buffer reads
    output logic obuf_req_valid,
    input logic obuf_req_ready,
    output logic [OBUF_AW-1:0] obuf_req_addr,
    input logic obuf_rsp_valid,
    input logic [WORD_W-1:0] obuf_rsp_data,
    // words to the packer
    output logic word_valid,
    input logic word_ready,
    output wr_word_t word,
    output logic src_done,
    output logic busy
);

  gw_obuf_rd_if obuf ();

  assign obuf_req_valid = obuf.req_valid;
  assign obuf.req_ready = obuf_req_ready;
  assign obuf_req_addr  = obuf.req_addr;
  assign obuf.rsp_valid = obuf_rsp_valid;
  assign obuf.rsp_data  = obuf_rsp_data;

  gw_dma_wr_src u_src (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .obuf(obuf.dma),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word(word),
      .src_done(src_done),
      .busy(busy)
  );

endmodule
