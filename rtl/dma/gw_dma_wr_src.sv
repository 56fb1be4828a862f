module gw_dma_wr_src
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    output logic job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // reads are the same for merged and separate rows
    input wr_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */

    gw_obuf_rd_if.dma obuf,

    output logic word_valid,
    input logic word_ready,
    output wr_word_t word,

    output logic src_done,
    output logic busy
);

  localparam int LW_W = ROW_BYTES_W - WORD_LANE_W + 1;
  localparam int TAG_COUNT_W = $clog2(WR_WORD_DEPTH + 1);
  localparam int PENDING_W = ROWS_W + 1;

  logic active;
  logic skip;
  logic across;
  logic [OBUF_AW-OBUF_LAW-1:0] bank;
  logic [OBUF_LAW-1:0] local_addr;
  logic [OBUF_LAW-1:0] row_addr;
  logic [LW_W-1:0] row_words;
  logic [LW_W-1:0] words_left;
  logic [ROWS_W-1:0] rows_left;
  logic [COUNT_W-1:0] tail;

  logic tag_in_ready;
  logic tag_valid;
  wr_tag_t tag_in;
  wr_tag_t tag;
  logic [TAG_COUNT_W-1:0] tag_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved at issue, so never low on a response
  logic word_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_word_t word_in;
  logic [TAG_COUNT_W-1:0] word_count;
  logic room;
  logic issue;
  logic last_word;
  logic last_row;
  logic skip_done;
  logic [PENDING_W-1:0] pending;

  function automatic logic [LW_W-1:0] words_of(logic [ROW_BYTES_W-1:0] bytes);
    return LW_W'((ROW_BYTES_W + 1)'(bytes) + (WORD_BYTES - 1)) >> WORD_LANE_W;
  endfunction

  // every read in flight has its word slot reserved
  assign room = (32'(tag_count) + 32'(word_count)) < WR_WORD_DEPTH;
  assign last_word = (words_left == LW_W'(1));
  assign last_row = (rows_left == '0);

  assign obuf.req_valid = active && !skip && room && tag_in_ready;
  assign obuf.req_addr = {bank, local_addr};
  assign issue = obuf.req_valid && obuf.req_ready;

  // a skipped request reports once the reads before it are back
  assign skip_done = active && skip && !tag_valid;
  assign job_ready = !active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      skip <= 1'b0;
      across <= 1'b0;
      bank <= '0;
      local_addr <= '0;
      row_addr <= '0;
      row_words <= '0;
      words_left <= '0;
      rows_left <= '0;
      tail <= '0;
    end else if (!active) begin
      if (job_valid) begin
        active <= 1'b1;
        skip <= job.skip;
        across <= job.across;
        bank <= job.req.src[OBUF_AW-1:OBUF_LAW];
        local_addr <= job.req.src[OBUF_LAW-1:0];
        row_addr <= job.req.src[OBUF_LAW-1:0];
        row_words <= words_of(job.req.row_bytes);
        words_left <= words_of(job.req.row_bytes);
        rows_left <= job.req.rows - 1'b1;
        tail <= (job.req.row_bytes[WORD_LANE_W-1:0] == '0) ? COUNT_W'(WORD_BYTES) :
            COUNT_W'(job.req.row_bytes[WORD_LANE_W-1:0]);
      end
    end else if (skip_done) begin
      active <= 1'b0;
    end else if (issue) begin
      local_addr <= local_addr + 1'b1;
      if (last_word) begin
        words_left <= row_words;
        rows_left  <= rows_left - 1'b1;
        if (across) begin
          bank <= bank + 1'b1;
          local_addr <= row_addr;
        end
        if (last_row) begin
          active <= 1'b0;
        end
      end else begin
        words_left <= words_left - 1'b1;
      end
    end
  end

  // reads in flight
  always_comb begin
    tag_in = '0;
    tag_in.count = last_word ? tail : COUNT_W'(WORD_BYTES);
    tag_in.req_last = last_word && last_row;
  end

  gw_fifo #(
      .WIDTH($bits(wr_tag_t)),
      .DEPTH(WR_WORD_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(issue),
      .in_ready(tag_in_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(obuf.rsp_valid),
      .out_data(tag),
      .count(tag_count)
  );

  // returned words
  always_comb begin
    word_in = '0;
    word_in.data = obuf.rsp_data;
    word_in.count = tag.count;
  end

  gw_fifo #(
      .WIDTH($bits(wr_word_t)),
      .DEPTH(WR_WORD_DEPTH)
  ) u_word_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(obuf.rsp_valid),
      .in_ready(word_in_ready),
      .in_data(word_in),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data(word),
      .count(word_count)
  );

  // src_done pulses, one a cycle, in request order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= '0;
      src_done <= 1'b0;
    end else begin
      pending <= pending + PENDING_W'(obuf.rsp_valid && tag.req_last) + PENDING_W'(skip_done)
          - PENDING_W'(pending != '0);
      src_done <= (pending != '0);
    end
  end

  assign busy = active || tag_valid || word_valid || (pending != '0) || src_done;

endmodule
