module gw_dma_rd
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    gw_rd_req_if.dma rd_req,

    output logic ar_valid,
    input logic ar_ready,
    output logic [ADDR_W-1:0] ar_addr,
    output logic [AXI_LEN_W-1:0] ar_len,

    input logic r_valid,
    output logic r_ready,
    input logic [AXI_DATA_W-1:0] r_data,
    input logic [1:0] r_resp,
    input logic r_last,

    gw_fill_if.source fill_act,
    gw_fill_if.source fill_wgt,
    gw_fill_if.source fill_param,

    output logic err_valid,
    input logic err_ready,
    output dma_err_t err,

    output logic idle
);

  localparam int CLIENTS = 3;
  localparam int WORD_QUEUE_DEPTH = 4;
  localparam int FILL_DEPTH = 2;

  // request queues
  logic req_in_ready;
  logic req_valid;
  logic req_ready;
  rd_req_t req;
  logic [$clog2(3)-1:0] req_count;
  logic geom_in_ready;
  logic geom_valid;
  logic geom_ready;
  rd_geom_t geom_in;
  rd_geom_t geom;
  logic [$clog2(RD_GEOM_DEPTH+1)-1:0] geom_count;
  logic accept;

  assign rd_req.ready = req_in_ready && geom_in_ready;
  assign accept = rd_req.valid && rd_req.ready;

  always_comb begin
    geom_in = '0;
    geom_in.client = rd_req.req.client;
    geom_in.layer = rd_req.req.layer;
    geom_in.merged = (rd_req.req.pitch == ADDR_W'(rd_req.req.row_bytes));
    geom_in.base = rd_req.req.base[OFFSET_W-1:0];
    geom_in.row_bytes = rd_req.req.row_bytes;
    geom_in.rows = rd_req.req.rows;
    geom_in.pitch = rd_req.req.pitch[OFFSET_W-1:0];
    geom_in.dest = rd_req.req.dest;
    geom_in.store_step = rd_req.req.store_step;
  end

  gw_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(2)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(accept),
      .in_ready(req_in_ready),
      .in_data(rd_req.req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data(req),
      .count(req_count)
  );

  gw_fifo #(
      .WIDTH($bits(rd_geom_t)),
      .DEPTH(RD_GEOM_DEPTH)
  ) u_geom_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(accept),
      .in_ready(geom_in_ready),
      .in_data(geom_in),
      .out_valid(geom_valid),
      .out_ready(geom_ready),
      .out_data(geom),
      .count(geom_count)
  );

  // bursts
  logic track_in_valid;
  logic track_in_ready;
  rd_track_t track_in;
  logic track_valid;
  logic track_ready;
  rd_track_t track;
  logic [$clog2(RD_TRACK_DEPTH+1)-1:0] track_count;
  logic burst_done;
  logic burst_busy;

  gw_dma_rd_burst u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .track_valid(track_in_valid),
      .track_ready(track_in_ready),
      .track(track_in),
      .burst_done(burst_done),
      .busy(burst_busy)
  );

  gw_fifo #(
      .WIDTH($bits(rd_track_t)),
      .DEPTH(RD_TRACK_DEPTH)
  ) u_track_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(track_in_valid),
      .in_ready(track_in_ready),
      .in_data(track_in),
      .out_valid(track_valid),
      .out_ready(track_ready),
      .out_data(track),
      .count(track_count)
  );

  // R beats and markers into tokens
  logic token_in_valid;
  logic token_in_ready;
  rd_token_t token_in;
  logic token_valid;
  logic token_ready;
  rd_token_t token;
  logic [$clog2(3)-1:0] token_count;
  logic err_in_valid;
  logic err_in_ready;
  dma_err_t err_in;
  logic [$clog2(3)-1:0] err_count;
  logic r_ready_int;
  logic r_take;
  logic marker_take;
  logic err_seen;

  assign r_ready_int = track_valid && !track.marker && token_in_ready && err_in_ready;
  assign r_ready = rst_n && r_ready_int;
  assign r_take = r_valid && r_ready;
  assign marker_take = track_valid && track.marker && token_in_ready;
  assign burst_done = r_take && r_last;
  assign track_ready = burst_done || marker_take;

  assign token_in_valid = r_take || marker_take;
  always_comb begin
    token_in = '0;
    token_in.data = r_data;
    token_in.err = r_resp[1];
    token_in.req_last = track.req_last && (track.marker || r_last);
    token_in.marker = track.marker;
  end

  assign err_in_valid = r_take && r_resp[1] && !err_seen;
  always_comb begin
    err_in = '0;
    err_in.layer = track.layer;
    err_in.resp = axi_resp_e'(r_resp);
    err_in.addr = {track.addr, LANE_W'(0)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_seen <= 1'b0;
    end else if (burst_done) begin
      err_seen <= 1'b0;
    end else if (err_in_valid) begin
      err_seen <= 1'b1;
    end
  end

  gw_fifo #(
      .WIDTH($bits(rd_token_t)),
      .DEPTH(2)
  ) u_token_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(token_in_valid),
      .in_ready(token_in_ready),
      .in_data(token_in),
      .out_valid(token_valid),
      .out_ready(token_ready),
      .out_data(token),
      .count(token_count)
  );

  gw_fifo #(
      .WIDTH($bits(dma_err_t)),
      .DEPTH(2)
  ) u_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(err_in_valid),
      .in_ready(err_in_ready),
      .in_data(err_in),
      .out_valid(err_valid),
      .out_ready(err_ready),
      .out_data(err),
      .count(err_count)
  );

  // store words
  logic word_in_valid;
  logic word_in_ready;
  rd_word_t word_in;
  logic word_valid;
  logic word_ready;
  rd_word_t word;
  logic [$clog2(WORD_QUEUE_DEPTH+1)-1:0] word_count;
  logic words_busy;

  gw_dma_rd_words u_words (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .geom_valid(geom_valid),
      .geom_ready(geom_ready),
      .geom(geom),
      .word_valid(word_in_valid),
      .word_ready(word_in_ready),
      .word(word_in),
      .busy(words_busy)
  );

  gw_fifo #(
      .WIDTH($bits(rd_word_t)),
      .DEPTH(WORD_QUEUE_DEPTH)
  ) u_word_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(word_in_valid),
      .in_ready(word_in_ready),
      .in_data(word_in),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data(word),
      .count(word_count)
  );

  // realigner
  logic [CLIENTS-1:0] out_ready;
  logic [CLIENTS-1:0] out_valid;
  fill_word_t out_word;
  logic align_busy;

  gw_dma_rd_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .squash(squash),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word(word),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .out_ready(out_ready),
      .out_valid(out_valid),
      .out_word(out_word),
      .busy(align_busy)
  );

  // client queues
  logic [CLIENTS-1:0] fill_valid;
  logic [CLIENTS-1:0] fill_ready;
  fill_word_t [CLIENTS-1:0] fill_word;
  logic [CLIENTS-1:0][$clog2(FILL_DEPTH+1)-1:0] fill_count;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    gw_fifo #(
        .WIDTH($bits(fill_word_t)),
        .DEPTH(FILL_DEPTH)
    ) u_fill_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .in_valid(out_valid[c]),
        .in_ready(out_ready[c]),
        .in_data(out_word),
        .out_valid(fill_valid[c]),
        .out_ready(fill_ready[c]),
        .out_data(fill_word[c]),
        .count(fill_count[c])
    );
  end

  assign fill_act.valid = fill_valid[CLIENT_ACT];
  assign fill_act.addr = fill_word[CLIENT_ACT].addr;
  assign fill_act.data = fill_word[CLIENT_ACT].data;
  assign fill_act.line_end = fill_word[CLIENT_ACT].line_end;
  assign fill_act.req_end = fill_word[CLIENT_ACT].req_end;
  assign fill_act.layer = fill_word[CLIENT_ACT].layer;
  assign fill_act.err = fill_word[CLIENT_ACT].err;
  assign fill_ready[CLIENT_ACT] = fill_act.ready;

  assign fill_wgt.valid = fill_valid[CLIENT_WGT];
  assign fill_wgt.addr = fill_word[CLIENT_WGT].addr;
  assign fill_wgt.data = fill_word[CLIENT_WGT].data;
  assign fill_wgt.line_end = fill_word[CLIENT_WGT].line_end;
  assign fill_wgt.req_end = fill_word[CLIENT_WGT].req_end;
  assign fill_wgt.layer = fill_word[CLIENT_WGT].layer;
  assign fill_wgt.err = fill_word[CLIENT_WGT].err;
  assign fill_ready[CLIENT_WGT] = fill_wgt.ready;

  assign fill_param.valid = fill_valid[CLIENT_PARAM];
  assign fill_param.addr = fill_word[CLIENT_PARAM].addr;
  assign fill_param.data = fill_word[CLIENT_PARAM].data;
  assign fill_param.line_end = fill_word[CLIENT_PARAM].line_end;
  assign fill_param.req_end = fill_word[CLIENT_PARAM].req_end;
  assign fill_param.layer = fill_word[CLIENT_PARAM].layer;
  assign fill_param.err = fill_word[CLIENT_PARAM].err;
  assign fill_ready[CLIENT_PARAM] = fill_param.ready;

  always_comb begin
    idle = (req_count == '0) && (geom_count == '0) && (track_count == '0) && (token_count == '0)
        && (word_count == '0) && (err_count == '0) && !burst_busy && !words_busy && !align_busy;
    for (int c = 0; c < CLIENTS; c++) begin
      idle &= (fill_count[c] == '0);
    end
  end

endmodule
