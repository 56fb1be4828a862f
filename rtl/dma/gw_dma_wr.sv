module gw_dma_wr
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    gw_wr_req_if.dma  wr_req,
    gw_obuf_rd_if.dma obuf,

    output logic aw_valid,
    input logic aw_ready,
    output logic [ADDR_W-1:0] aw_addr,
    output logic [AXI_LEN_W-1:0] aw_len,

    output logic w_valid,
    input logic w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic w_last,

    input logic b_valid,
    output logic b_ready,
    input logic [1:0] b_resp,

    output logic err_valid,
    input logic err_ready,
    output dma_err_t err,

    output logic idle
);

  localparam int JOB_DEPTH = 2;
  localparam int CMD_DEPTH = 4;
  localparam int BURST_DEPTH = 4;
  localparam int RANGE_DEPTH = 2;

  // requests go to the buffer reader and the beat walker alike
  wr_job_t job_in;
  logic src_job_in_ready;
  logic beat_job_in_ready;
  logic accept;
  logic src_job_valid;
  logic src_job_ready;
  wr_job_t src_job;
  logic [$clog2(JOB_DEPTH+1)-1:0] src_job_count;
  logic beat_job_valid;
  logic beat_job_ready;
  wr_job_t beat_job;
  logic [$clog2(JOB_DEPTH+1)-1:0] beat_job_count;

  assign wr_req.ready = src_job_in_ready && beat_job_in_ready;
  assign accept = wr_req.valid && wr_req.ready;

  always_comb begin
    job_in = '0;
    job_in.req = wr_req.req;
    job_in.merged = (wr_req.req.pitch == ADDR_W'(wr_req.req.row_bytes));
    job_in.across = wr_req.across;
    job_in.skip = squash[wr_req.req.layer];
  end

  gw_fifo #(
      .WIDTH($bits(wr_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_src_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(accept),
      .in_ready(src_job_in_ready),
      .in_data(job_in),
      .out_valid(src_job_valid),
      .out_ready(src_job_ready),
      .out_data(src_job),
      .count(src_job_count)
  );

  gw_fifo #(
      .WIDTH($bits(wr_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_beat_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(accept),
      .in_ready(beat_job_in_ready),
      .in_data(job_in),
      .out_valid(beat_job_valid),
      .out_ready(beat_job_ready),
      .out_data(beat_job),
      .count(beat_job_count)
  );

  // buffer words
  logic word_valid;
  logic word_ready;
  wr_word_t word;
  logic src_busy;

  gw_dma_wr_src u_src (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(src_job_valid),
      .job_ready(src_job_ready),
      .job(src_job),
      .obuf(obuf),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word(word),
      .src_done(wr_req.src_done),
      .busy(src_busy)
  );

  // byte ranges, then bursts and beat commands
  logic range_in_valid;
  logic range_in_ready;
  wr_range_t range_in;
  logic range_busy;

  gw_dma_wr_range u_range (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(beat_job_valid),
      .job_ready(beat_job_ready),
      .job(beat_job),
      .range_valid(range_in_valid),
      .range_ready(range_in_ready),
      .range(range_in),
      .busy(range_busy)
  );

  logic range_valid;
  logic range_ready;
  wr_range_t range;
  logic [$clog2(RANGE_DEPTH+1)-1:0] range_count;

  gw_fifo #(
      .WIDTH($bits(wr_range_t)),
      .DEPTH(RANGE_DEPTH)
  ) u_range_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(range_in_valid),
      .in_ready(range_in_ready),
      .in_data(range_in),
      .out_valid(range_valid),
      .out_ready(range_ready),
      .out_data(range),
      .count(range_count)
  );

  logic burst_in_valid;
  logic burst_in_ready;
  wr_burst_t burst_in;
  logic cmd_in_valid;
  logic cmd_in_ready;
  wr_beat_cmd_t cmd_in;
  logic beats_busy;

  gw_dma_wr_beats u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .range_valid(range_valid),
      .range_ready(range_ready),
      .range(range),
      .burst_valid(burst_in_valid),
      .burst_ready(burst_in_ready),
      .burst(burst_in),
      .cmd_valid(cmd_in_valid),
      .cmd_ready(cmd_in_ready),
      .cmd(cmd_in),
      .busy(beats_busy)
  );

  logic cmd_valid;
  logic cmd_ready;
  wr_beat_cmd_t cmd;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_count;

  gw_fifo #(
      .WIDTH($bits(wr_beat_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(cmd_in_valid),
      .in_ready(cmd_in_ready),
      .in_data(cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data(cmd),
      .count(cmd_count)
  );

  logic burst_valid;
  logic burst_ready;
  wr_burst_t burst;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;

  gw_fifo #(
      .WIDTH($bits(wr_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(burst_in_valid),
      .in_ready(burst_in_ready),
      .in_data(burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data(burst),
      .count(burst_count)
  );

  // packer into the W data queue
  logic beat_in_valid;
  logic beat_in_ready;
  wr_beat_t beat_in;
  logic pack_busy;

  gw_dma_wr_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word(word),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .beat_valid(beat_in_valid),
      .beat_ready(beat_in_ready),
      .beat(beat_in),
      .busy(pack_busy)
  );

  logic beat_valid;
  logic beat_ready;
  wr_beat_t beat;
  logic [$clog2(WR_DATA_DEPTH+1)-1:0] beat_count;

  gw_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(WR_DATA_DEPTH)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(beat_in_valid),
      .in_ready(beat_in_ready),
      .in_data(beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(beat_count)
  );

  // address, data and response channels
  logic resp_busy;

  gw_dma_wr_resp u_resp (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst(burst),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_resp(b_resp),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err(err),
      .done(wr_req.done),
      .done_err(wr_req.done_err),
      .busy(resp_busy)
  );

  assign idle = (src_job_count == '0) && (beat_job_count == '0) && (range_count == '0)
      && (cmd_count == '0) && (burst_count == '0) && (beat_count == '0) && !src_busy
      && !range_busy && !beats_busy && !pack_busy && !resp_busy;

endmodule
